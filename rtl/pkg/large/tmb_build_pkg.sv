// Large build: 16 lane partitions, 64 arrays, 128 scan chains.
package tmb_build_pkg;

  // NODES AND ARRAYS
  localparam int NODES = 16;
  localparam int NODE_BITS = 4;
  localparam int SLOTS = 4;
  localparam int SLOT_COUNT_BITS = $clog2(SLOTS + 1);
  localparam int ARRAYS = NODES * SLOTS;
  localparam int ARRAY_BITS = 6;

  // Per-slot descriptors, identical on every node
  localparam bit SLOT_TWO_PORT[SLOTS] = '{1'b1, 1'b1, 1'b0, 1'b0};
  localparam int SLOT_DEPTH[SLOTS] = '{64, 64, 4096, 256};
  localparam int SLOT_ADDR_BITS[SLOTS] = '{6, 6, 12, 8};
  localparam int SLOT_WIDTH[SLOTS] = '{64, 64, 144, 16};
  localparam bit SLOT_ECC[SLOTS] = '{1'b0, 1'b0, 1'b1, 1'b0};
  localparam int SLOT_LATENCY[SLOTS] = '{1, 1, 2, 1};
  localparam bit SLOT_RF[SLOTS] = '{1'b1, 1'b1, 1'b0, 1'b0};
  localparam int SLOT_RF_BANK[SLOTS] = '{0, 1, 0, 0};

  // REGISTER FILE MAPPING
  localparam int RF_LANES = NODES;
  localparam int RF_BANKS = 2;
  localparam int RF_VREGS = 32;
  localparam int RF_ELEMENTS = 64;
  localparam int RF_ELEMENTS_PER_LANE = RF_ELEMENTS / RF_LANES;

  // SCAN
  localparam int CHAINS_PER_NODE = 8;
  localparam int CHAINS = NODES * CHAINS_PER_NODE;
  localparam int VECTOR_WORDS = CHAINS / 32;

  // POWER
  localparam int BUDGET_RESET = 2048;

endpackage
