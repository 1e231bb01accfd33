// Packet, command and record formats shared by every unit.
package tmb_pkg;

  // BUS AND PACKET
  localparam int WORD_BITS = 32;
  localparam logic [WORD_BITS-1:0] SYNC_WORD = 32'h7E4D_B15A;
  localparam int LEN_BITS = 9;
  localparam int SEQ_BITS = 8;
  localparam int OPCODE_BITS = 8;
  localparam int STATUS_BITS = 4;
  localparam int EPOCH_BITS = 2;
  localparam int NODE_ID_BITS = 5;
  localparam int NODE_MASK_BITS = 16;
  localparam int SLOT_MASK_BITS = 4;
  localparam int SLOT_BITS = 2;
  localparam int MAX_CMD_PAYLOAD = 32;
  localparam int CMD_INDEX_BITS = $clog2(MAX_CMD_PAYLOAD);
  localparam int CMD_COUNT_BITS = CMD_INDEX_BITS + 1;  // counts past MAX_CMD_PAYLOAD
  localparam int MAX_SCAN_PAYLOAD = 256;
  localparam int MAX_RSP_PAYLOAD = 64;
  localparam int RSP_INDEX_BITS = $clog2(MAX_RSP_PAYLOAD);
  localparam int MAX_PACKET_WORDS = MAX_SCAN_PAYLOAD + 4;
  localparam int HEADER_WORDS = 2;  // route and command words on the ring
  localparam logic [NODE_ID_BITS-1:0] DEST_ROOT = 5'h1F;

  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [LEN_BITS-1:0] len_t;
  typedef logic [SEQ_BITS-1:0] seq_t;
  typedef logic [EPOCH_BITS-1:0] epoch_t;

  // Route word (word 1)
  typedef struct packed {
    logic                      broadcast;
    logic [NODE_ID_BITS-1:0]   dest;
    logic [NODE_MASK_BITS-1:0] node_mask;
    logic [SLOT_MASK_BITS-1:0] slot_mask;
    logic [5:0]                reserved;
  } route_t;

  // Command word (word 2); status is zero in requests
  typedef struct packed {
    logic [OPCODE_BITS-1:0] opcode;
    len_t                   length;
    seq_t                   seq;
    logic [2:0]             reserved;
    logic [STATUS_BITS-1:0] status;
  } command_t;

  localparam logic [OPCODE_BITS-1:0] RESPONSE_BIT = 8'h80;

  // OPCODES
  typedef enum logic [OPCODE_BITS-1:0] {
    OP_NOP           = 8'h01,
    OP_ECHO          = 8'h02,
    OP_CONFIG_ALG    = 8'h10,
    OP_START         = 8'h11,
    OP_STOP          = 8'h12,
    OP_RESUME        = 8'h13,
    OP_SET_BP        = 8'h14,
    OP_CLEAR_BP      = 8'h15,
    OP_READ_STATUS   = 8'h16,
    OP_READ_FAIL     = 8'h17,
    OP_CLEAR_STATUS  = 8'h18,
    OP_RUN_RA        = 8'h20,
    OP_READ_RA       = 8'h21,
    OP_APPLY_RA      = 8'h22,
    OP_READ_REPAIR   = 8'h23,
    OP_WRITE_REPAIR  = 8'h24,
    OP_SET_ECC       = 8'h28,
    OP_CLEAR_ECC     = 8'h29,
    OP_READ_ECC      = 8'h2A,
    OP_SCAN_CONFIG   = 8'h30,
    OP_SCAN_DATA     = 8'h31,
    OP_SCAN_READ     = 8'h32,
    OP_ROOT_STATUS   = 8'h40,
    OP_READ_COUNTERS = 8'h41,
    OP_SET_IDLE      = 8'h42,
    OP_SET_BUDGET    = 8'h43,
    OP_SET_RANKS     = 8'h44,
    OP_READ_POWER    = 8'h45,
    OP_SCAN_CAPTURE  = 8'h48,
    OP_CHAIN_LOAD    = 8'h50,
    OP_CHAIN_CAPTURE = 8'h51,
    OP_FUSE_PROGRAM  = 8'h52,
    OP_FUSE_VERIFY   = 8'h53,
    OP_FUSE_BOOT     = 8'h54,
    OP_FUSE_READ     = 8'h55
  } opcode_e;

  // STATUS CODES
  typedef enum logic [STATUS_BITS-1:0] {
    ST_OK            = 4'h0,
    ST_DUPLICATE     = 4'h1,
    ST_CRC_ERROR     = 4'h2,
    ST_HEADER_ERROR  = 4'h3,
    ST_SEQ_ERROR     = 4'h4,
    ST_ADDR_ERROR    = 4'h5,
    ST_TIMEOUT       = 4'h6,
    ST_STATE_ERROR   = 4'h7,
    ST_PARAM_ERROR   = 4'h8,
    ST_BUDGET_ERROR  = 4'h9,
    ST_NOT_SUPPORTED = 4'hA,
    ST_NODE_ERROR    = 4'hB,
    ST_FUSE_ERROR    = 4'hC,
    ST_CHAIN_ERROR   = 4'hD
  } status_e;

  // Array-mask rule of an opcode
  typedef enum logic [1:0] {
    SLOTS_ZERO = 2'd0,  // mask must be zero
    SLOTS_ANY  = 2'd1,  // at least one array
    SLOTS_ONE  = 2'd2   // exactly one array
  } slot_rule_e;

  typedef struct packed {
    logic       known;
    logic       root;          // addressed to the root controller
    logic       multicast_ok;  // broadcast flag allowed
    logic       scan_class;    // holds local scan delivery while unfinished
    logic       scan_data;     // cut-through, parallel port only, posted
    slot_rule_e slot_rule;
    len_t       max_payload;   // request payload limit in words
    len_t       max_response;  // largest response payload in words
  } opcode_info_t;

  // Opcode properties table
  function automatic opcode_info_t opcode_info(logic [OPCODE_BITS-1:0] opcode);
    opcode_info_t info;
    info = '0;
    info.known = 1'b1;
    unique case (opcode)
      OP_NOP: begin
        info.multicast_ok = 1'b1;
        info.slot_rule = SLOTS_ZERO;
        info.max_payload = 9'd0;
        info.max_response = 9'd3;
      end
      OP_ECHO: begin
        info.slot_rule = SLOTS_ZERO;
        info.max_payload = 9'd32;
        info.max_response = 9'd32;
      end
      OP_CONFIG_ALG: begin
        info.multicast_ok = 1'b1;
        info.slot_rule = SLOTS_ZERO;
        info.max_payload = 9'd17;
        info.max_response = 9'd3;
      end
      OP_START: begin
        info.multicast_ok = 1'b1;
        info.slot_rule = SLOTS_ANY;
        info.max_payload = 9'd2;
        info.max_response = 9'd3;
      end
      OP_STOP, OP_RESUME, OP_CLEAR_STATUS, OP_RUN_RA, OP_APPLY_RA: begin
        info.multicast_ok = 1'b1;
        info.slot_rule = SLOTS_ANY;
        info.max_payload = 9'd0;
        info.max_response = 9'd3;
      end
      OP_SET_BP: begin
        info.multicast_ok = 1'b1;
        info.slot_rule = SLOTS_ZERO;
        info.max_payload = 9'd13;
        info.max_response = 9'd3;
      end
      OP_CLEAR_BP: begin
        info.multicast_ok = 1'b1;
        info.slot_rule = SLOTS_ZERO;
        info.max_payload = 9'd1;
        info.max_response = 9'd3;
      end
      OP_READ_STATUS: begin
        info.slot_rule = SLOTS_ZERO;
        info.max_payload = 9'd0;
        info.max_response = 9'd21;
      end
      OP_READ_FAIL: begin
        info.slot_rule = SLOTS_ONE;
        info.max_payload = 9'd1;
        info.max_response = 9'd57;
      end
      OP_READ_RA: begin
        info.slot_rule = SLOTS_ONE;
        info.max_payload = 9'd0;
        info.max_response = 9'd3;
      end
      OP_READ_REPAIR: begin
        info.slot_rule = SLOTS_ONE;
        info.max_payload = 9'd0;
        info.max_response = 9'd2;
      end
      OP_WRITE_REPAIR: begin
        info.slot_rule = SLOTS_ONE;
        info.max_payload = 9'd2;
        info.max_response = 9'd2;
      end
      OP_SET_ECC: begin
        info.multicast_ok = 1'b1;
        info.slot_rule = SLOTS_ANY;
        info.max_payload = 9'd2;
        info.max_response = 9'd3;
      end
      OP_CLEAR_ECC: begin
        info.multicast_ok = 1'b1;
        info.slot_rule = SLOTS_ANY;
        info.max_payload = 9'd0;
        info.max_response = 9'd3;
      end
      OP_READ_ECC: begin
        info.slot_rule = SLOTS_ONE;
        info.max_payload = 9'd1;
        info.max_response = 9'd22;
      end
      OP_SCAN_CONFIG: begin
        info.multicast_ok = 1'b1;
        info.scan_class = 1'b1;
        info.slot_rule = SLOTS_ZERO;
        info.max_payload = 9'd2;
        info.max_response = 9'd3;
      end
      OP_SCAN_DATA: begin
        info.multicast_ok = 1'b1;
        info.scan_data = 1'b1;
        info.slot_rule = SLOTS_ZERO;
        info.max_payload = 9'd256;
        info.max_response = 9'd0;
      end
      OP_SCAN_READ: begin
        info.scan_class = 1'b1;
        info.slot_rule = SLOTS_ZERO;
        info.max_payload = 9'd0;
        info.max_response = 9'd4;
      end
      OP_ROOT_STATUS: begin
        info.root = 1'b1;
        info.max_payload = 9'd0;
        info.max_response = 9'd4;
      end
      OP_READ_COUNTERS: begin
        info.root = 1'b1;
        info.max_payload = 9'd0;
        info.max_response = 9'd20;
      end
      OP_SET_IDLE: begin
        info.root = 1'b1;
        info.max_payload = 9'd2;
        info.max_response = 9'd0;
      end
      OP_SET_BUDGET: begin
        info.root = 1'b1;
        info.max_payload = 9'd1;
        info.max_response = 9'd1;
      end
      OP_SET_RANKS: begin
        info.root = 1'b1;
        info.max_payload = 9'd16;
        info.max_response = 9'd0;
      end
      OP_READ_POWER: begin
        info.root = 1'b1;
        info.max_payload = 9'd0;
        info.max_response = 9'd6;
      end
      OP_SCAN_CAPTURE: begin
        info.root = 1'b1;
        info.max_payload = 9'd0;
        info.max_response = 9'd0;
      end
      OP_CHAIN_LOAD, OP_CHAIN_CAPTURE, OP_FUSE_PROGRAM, OP_FUSE_VERIFY, OP_FUSE_BOOT: begin
        info.root = 1'b1;
        info.max_payload = 9'd0;
        info.max_response = 9'd1;
      end
      OP_FUSE_READ: begin
        info.root = 1'b1;
        info.max_payload = 9'd1;
        info.max_response = 9'd2;
      end
      default: info.known = 1'b0;
    endcase
    return info;
  endfunction

  // RING FLIT
  // Verdict of a cut-through packet, valid on its last flit
  typedef enum logic [1:0] {
    VERDICT_NONE    = 2'd0,
    VERDICT_PASS    = 2'd1,
    VERDICT_CRC     = 2'd2,
    VERDICT_ABORTED = 2'd3
  } verdict_e;

  typedef enum logic {
    PORT_PARALLEL = 1'b0,
    PORT_TAP      = 1'b1
  } port_e;

  // Packet words without sync and CRC, plus sideband tags
  typedef struct packed {
    logic     first;
    logic     last;
    port_e    port;
    epoch_t   epoch;
    verdict_e verdict;
    word_t    data;
  } flit_t;

  // MARCH MICROCODE
  localparam int MAX_ELEMENTS = 16;
  localparam int MAX_OPS = 8;
  localparam int ELEMENT_BITS = 4;
  localparam int ELEMENT_COUNT_BITS = ELEMENT_BITS + 1;  // 0 to MAX_ELEMENTS
  localparam int OP_INDEX_BITS = 3;
  localparam int PAUSE_BITS = 24;
  localparam int ROW_BITS = 12;
  localparam int STRIDE_BITS = 4;

  typedef enum logic [1:0] {
    OP_KIND_READ  = 2'd0,
    OP_KIND_WRITE = 2'd1,
    OP_KIND_RDW   = 2'd2   // write on the write port, read the old value on the read port
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic     polarity;
  } march_op_t;

  typedef enum logic [1:0] {
    ORDER_UP         = 2'd0,
    ORDER_DOWN       = 2'd1,
    ORDER_COMPLEMENT = 2'd2,
    ORDER_STRIDE     = 2'd3
  } addr_order_e;

  // One element word; a pause element reuses the low 24 bits as its cycle count
  typedef struct packed {
    logic                     pause;
    addr_order_e              order;
    logic [OP_INDEX_BITS-1:0] last_op;
    march_op_t [MAX_OPS-1:0]  ops;
    logic [1:0]               reserved;
  } march_element_t;

  typedef struct packed {
    logic [15:0] reserved_high;
    logic [STRIDE_BITS-1:0] stride_log2;
    logic [6:0] reserved_low;
    logic [ELEMENT_COUNT_BITS-1:0] element_count;
  } alg_header_t;

  typedef enum logic [2:0] {
    BG_SOLID         = 3'd0,
    BG_CHECKERBOARD  = 3'd1,
    BG_ROW_STRIPE    = 3'd2,
    BG_COLUMN_STRIPE = 3'd3,
    BG_WORD          = 3'd4
  } background_e;

  // START payload word 0 (word 1 is the programmed background word)
  typedef struct packed {
    logic [24:0] reserved;
    logic        ecc_view;
    background_e background;
    logic        stop_on_fail;
    logic        raw_view;
    logic        diagnosis;
  } start_flags_t;

  // ARRAY STATE
  typedef enum logic [2:0] {
    ARRAY_IDLE    = 3'd0,
    ARRAY_WAITING = 3'd1,  // started, waiting for a power grant
    ARRAY_RUNNING = 3'd2,
    ARRAY_STOPPING = 3'd3, // draining after a stop request
    ARRAY_STOPPED = 3'd4,
    ARRAY_DONE    = 3'd5
  } array_state_e;

  typedef enum logic [2:0] {
    STOP_NONE        = 3'd0,
    STOP_FAIL        = 3'd1,
    STOP_BREAKPOINT0 = 3'd2,
    STOP_BREAKPOINT1 = 3'd3,
    STOP_COMMAND     = 3'd4
  } stop_cause_e;

  // BREAKPOINTS
  localparam int BREAKPOINTS = 2;
  typedef struct packed {
    logic [23:0] reserved;
    logic [1:0]  slot;
    logic        data_enable;
    logic        vector_form;
    logic [2:0]  reserved_low;
    logic        index;
  } bp_control_t;

  // SET_BP word 1 in vector form
  localparam int VREG_BITS = 5;
  localparam int VECTOR_ELEMENT_BITS = 6;

  typedef struct packed {
    logic [9:0]                     reserved_high;
    logic [VECTOR_ELEMENT_BITS-1:0] element;
    logic [10:0]                    reserved_low;
    logic [VREG_BITS-1:0]           vreg;
  } bp_vector_t;

  // ECC
  localparam int ECC_DATA_BITS = 64;
  localparam int ECC_CHECK_BITS = 8;
  localparam int ECC_CODE_BITS = ECC_DATA_BITS + ECC_CHECK_BITS;
  localparam int MAX_CODE_WORDS = 2;
  localparam int ECC_COLUMN_BITS = 8;  // stored column of an injection position
  localparam int ECC_COUNT_BITS = 16;
  localparam int ECC_EVENT_NUMBER_BITS = 16;
  localparam int ECC_LOG_DEPTH = 8;
  localparam int ECC_LOG_COUNT_BITS = $clog2(ECC_LOG_DEPTH + 1);
  localparam int ECC_ENTRY_WORDS = 2;
  localparam int ECC_READ_HEAD_WORDS = 6;  // READ_ECC words ahead of the entries

  typedef enum logic [1:0] {
    ECC_NONE          = 2'd0,
    ECC_CORRECTED     = 2'd1,
    ECC_UNCORRECTABLE = 2'd2
  } ecc_result_e;

  typedef enum logic {
    ECC_SOURCE_FUNCTIONAL = 1'b0,
    ECC_SOURCE_TEST       = 1'b1
  } ecc_source_e;

  // Decode outcome of one code word
  typedef struct packed {
    ecc_result_e               result;
    logic [ECC_CHECK_BITS-1:0] syndrome;
  } ecc_code_status_t;

  // Syndrome event of one decoded read, as the wrapper reports it
  typedef struct packed {
    logic [ROW_BITS-1:0]                   row;     // logical row
    ecc_source_e                           source;
    logic                                  spare;   // a spare row served the read
    ecc_code_status_t [MAX_CODE_WORDS-1:0] code;    // code word 1 is zero on a 72-bit array
  } ecc_event_t;

  typedef enum logic [1:0] {
    INJECT_OFF    = 2'd0,
    INJECT_ONCE   = 2'd1,  // next write only
    INJECT_ALWAYS = 2'd2
  } inject_mode_e;

  // Injection word (SET_ECC word 1 and READ_ECC word 3)
  typedef struct packed {
    logic [1:0]                 reserved_high;
    logic                       test;           // ECC-view test writes
    logic                       functional;     // functional writes
    inject_mode_e               mode;
    logic                       reserved_mid;
    logic                       valid1;
    logic [ECC_COLUMN_BITS-1:0] column1;
    logic [6:0]                 reserved_low;
    logic                       valid0;
    logic [ECC_COLUMN_BITS-1:0] column0;
  } ecc_inject_t;

  // SET_ECC payload word 0
  typedef struct packed {
    logic [ECC_COUNT_BITS-1:0] threshold;       // corrected-count alarm, 0 is off
    logic [14:0]               reserved;
    logic                      log_functional;
  } ecc_settings_t;

  // Log entry: the event as logged, with its slot and running number
  typedef struct packed {
    logic [ECC_EVENT_NUMBER_BITS-1:0] number;
    logic [SLOT_BITS-1:0]             slot;
    ecc_event_t                       event_data;
  } ecc_entry_t;

  // READ_ECC payload word 0
  typedef struct packed {
    logic [7:0]                       reserved_high;
    logic [3:0]                       max_entries;        // 0 reads the most allowed
    logic [2:0]                       reserved_low;
    logic                             acknowledge_valid;
    logic [ECC_EVENT_NUMBER_BITS-1:0] acknowledge;
  } ecc_read_t;

  // FAIL RECORDS
  localparam int FAIL_FIFO_DEPTH = 8;
  localparam int MAX_DATA_BITS = 144;
  localparam int MAX_PHYS_BITS = MAX_DATA_BITS + 2;
  localparam int SYNDROME_WORDS = 5;
  localparam int RECORD_WORDS = 2 + SYNDROME_WORDS;
  localparam int MAX_RECORDS_PER_READ = 8;
  localparam int RECORD_INDEX_BITS = $clog2(MAX_RECORDS_PER_READ);  // record of one read
  localparam int RECORD_WORD_BITS = $clog2(RECORD_WORDS);  // word of one record
  localparam int RECORD_COUNT_BITS = $clog2(FAIL_FIFO_DEPTH + 1);  // records held or acknowledged
  localparam int FAIL_COUNTER_BITS = 16;

  // READ_FAIL payload word 0
  typedef struct packed {
    logic [23:0] reserved;
    logic [RECORD_COUNT_BITS-1:0] max_records;  // 0 reads the most allowed
    logic [RECORD_COUNT_BITS-1:0] acknowledge;
  } fail_read_t;

  typedef struct packed {
    logic [1:0]                       slot;
    logic [ELEMENT_BITS-1:0]          element;
    logic [OP_INDEX_BITS-1:0]         op;
    logic                             spare;
    logic                             register_file;
    logic [4:0]                       reserved;
    ecc_result_e [MAX_CODE_WORDS-1:0] ecc_result;     // ECC view only
    logic [ROW_BITS-1:0]              row;
  } record_head_t;

  localparam int RECORD_VECTOR_BITS = 8;

  typedef struct packed {
    logic [15:0]                   reserved;
    logic [RECORD_VECTOR_BITS-1:0] vreg;
    logic [RECORD_VECTOR_BITS-1:0] element;
  } record_vector_t;

  // REPAIR REGISTER
  localparam int COL_BITS = 8;
  localparam int REPAIR_BITS = 44;

  typedef struct packed {
    logic                valid;
    logic [ROW_BITS-1:0] row;
  } spare_row_t;

  typedef struct packed {
    logic                valid;
    logic [COL_BITS-1:0] col;
  } spare_col_t;

  // Chain order: col1 is shifted out first, row0 last
  typedef struct packed {
    spare_col_t col1;
    spare_col_t col0;
    spare_row_t row1;
    spare_row_t row0;
  } repair_t;

  // Repair words of WRITE_REPAIR, READ_REPAIR and READ_RA
  typedef struct packed {
    logic [2:0] reserved_high;
    spare_row_t row1;
    logic [2:0] reserved_low;
    spare_row_t row0;
  } repair_rows_word_t;

  typedef struct packed {
    logic [13:0] reserved;
    spare_col_t  col1;
    spare_col_t  col0;
  } repair_cols_word_t;

  // NODE STATUS AND SCAN SETTINGS
  localparam int STATUS_WORDS_PER_SLOT = 5;
  localparam int SCAN_LENGTH_BITS = 16;
  localparam int CAPTURE_COUNT_BITS = 4;
  localparam int SCAN_REPORT_WORDS = 4;

  // SCAN_CONFIG payload word 0
  typedef struct packed {
    logic [10:0]                   reserved;
    logic                          compare;        // 0 MISR, 1 compare
    logic [CAPTURE_COUNT_BITS-1:0] capture_count;
    logic [SCAN_LENGTH_BITS-1:0]   chain_length;   // in vectors
  } scan_config_t;

  // INGRESS COUNTERS AND SETTINGS
  localparam int COUNTER_BITS = 16;
  localparam int IDLE_BITS = 20;
  localparam logic [IDLE_BITS-1:0] IDLE_LIMIT_RESET = 20'd1024;

  // Saturating counters of one port
  typedef struct packed {
    logic [COUNTER_BITS-1:0] accepted;
    logic [COUNTER_BITS-1:0] hunt_discards;
    logic [COUNTER_BITS-1:0] crc_errors;
    logic [COUNTER_BITS-1:0] header_errors;
    logic [COUNTER_BITS-1:0] seq_errors;
    logic [COUNTER_BITS-1:0] duplicates;
    logic [COUNTER_BITS-1:0] addr_errors;
    logic [COUNTER_BITS-1:0] timeouts;
    logic [COUNTER_BITS-1:0] reset_drops;
  } port_counters_t;

  typedef struct packed {
    logic [IDLE_BITS-1:0] limit;
    logic                 command_enable;
    logic                 scan_enable;
  } idle_config_t;

  // POWER
  localparam int WEIGHT_BITS = 16;
  localparam int RANK_BITS = 8;

  // TAP
  localparam int IR_BITS = 4;
  localparam logic [IR_BITS-1:0] IR_EXTEST = 4'b0000;
  localparam logic [IR_BITS-1:0] IR_IDCODE = 4'b0010;
  localparam logic [IR_BITS-1:0] IR_PACKET = 4'b1000;
  localparam logic [IR_BITS-1:0] IR_STATUS = 4'b1001;
  localparam logic [IR_BITS-1:0] IR_BYPASS = 4'b1111;
  localparam logic [31:0] IDCODE_DEFAULT = 32'h07B5_1001;
  localparam int PACKET_DR_BITS = 34;
  localparam int STATUS_DR_BITS = 32;

endpackage
