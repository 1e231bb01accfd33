// Memory wrapper of one array with test and functional access, repair and the compare pipeline.
module tmb_mem_wrap
  import tmb_pkg::*;
#(
    parameter bit TWO_PORT  = 1'b0,
    parameter int DEPTH     = 64,
    parameter int ADDR_BITS = 6,
    parameter int WIDTH     = 16,
    parameter int LATENCY   = 1,
    parameter bit ECC       = 1'b0
) (
    input logic clk,
    input logic rst,

    // TEST SIDE
    tmb_test_if.wrap      test,
    tmb_cmp_if.wrap       cmp,
    tmb_wrap_ctrl_if.wrap ctrl,
    tmb_ecc_if.wrap       ecc,

    // REPAIR CHAIN SEGMENT
    input  logic chain_shift,
    input  logic chain_update,
    input  logic chain_capture,
    input  logic chain_in,
    output logic chain_out,

    // FUNCTIONAL PORT
    input  logic                     func_read,
    // verilator lint_off UNUSEDSIGNAL
    // Functional ports are sized for the widest array, so the bits above this array are ignored.
    input  logic [     ROW_BITS-1:0] func_read_addr,
    // verilator lint_on UNUSEDSIGNAL
    output logic [MAX_DATA_BITS-1:0] func_read_data,
    output logic                     func_read_corrected,
    output logic                     func_read_uncorrectable,
    input  logic                     func_write,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [     ROW_BITS-1:0] func_write_addr,
    input  logic [MAX_DATA_BITS-1:0] func_write_data,
    // verilator lint_on UNUSEDSIGNAL
    output logic                     test_active
);

  localparam int PHYS_BITS = WIDTH + 2;
  localparam int CODE_WORDS = ECC ? WIDTH / ECC_CODE_BITS : 1;
  localparam int DATA_BITS = ECC ? CODE_WORDS * ECC_DATA_BITS : WIDTH;

  typedef logic [ADDR_BITS-1:0] addr_t;
  typedef logic [PHYS_BITS-1:0] phys_t;

  // PARAMETER CHECKS
  if (DEPTH != (1 << ADDR_BITS) || ADDR_BITS < 2 || ADDR_BITS > ROW_BITS) begin : g_bad_depth
    $error("tmb_mem_wrap: DEPTH must be 2**ADDR_BITS with ADDR_BITS from 2 to ROW_BITS");
  end
  if (WIDTH < 1 || WIDTH > MAX_DATA_BITS || LATENCY < 1 || LATENCY > 2) begin : g_bad_shape
    $error("tmb_mem_wrap: WIDTH or LATENCY out of range");
  end
  if (ECC && (WIDTH != CODE_WORDS * ECC_CODE_BITS || CODE_WORDS > MAX_CODE_WORDS))
  begin : g_bad_code
    $error("tmb_mem_wrap: an ECC array is 72 or 144 bits wide");
  end

  // REPAIR REGISTER AND CHAIN SEGMENT
  repair_t repair;
  repair_t chain_register;

  always_ff @(posedge clk) begin
    if (rst) begin
      repair         <= '0;
      chain_register <= '0;
    end else begin
      if (chain_capture) begin
        chain_register <= repair;
      end else if (chain_shift) begin
        chain_register <= {chain_register[REPAIR_BITS-2:0], chain_in};
      end
      if (chain_update) begin
        repair <= chain_register;
      end else if (ctrl.repair_write) begin
        repair <= ctrl.repair_value;
      end
    end
  end

  assign ctrl.repair_active = repair;
  assign chain_out          = chain_register[REPAIR_BITS-1];

  // REQUEST REGISTER
  // The sequencer decides issue late in its cycle, so the operation is registered here and the
  // CAM, the background and the steering all start from this register.
  typedef struct packed {
    logic                     write_polarity;
    logic                     expect_polarity;
    addr_t                    row;
    logic [ELEMENT_BITS-1:0]  element;
    logic [OP_INDEX_BITS-1:0] op;
    logic [BREAKPOINTS-1:0]   bp_pending;
    logic                     last;
  } request_t;

  logic        active;
  logic        issue_read;
  logic        issue_write;
  logic        request_valid;
  logic        request_read;
  logic        request_write;
  logic        request_raw;  // raw-view operation in the request register
  request_t    request;
  background_e background;
  word_t       background_word;

  assign active = test.active;
  assign issue_read = test.valid && test.kind != OP_KIND_WRITE;
  assign issue_write = test.valid &&
      (test.kind == OP_KIND_WRITE || (TWO_PORT && test.kind == OP_KIND_RDW));

  // Rows above the address width never come from this array's sequencer
  // verilator lint_off UNUSEDSIGNAL
  logic unused_row;
  assign unused_row = ^test.row;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (rst) begin
      request_valid <= 1'b0;
      request_read  <= 1'b0;
      request_write <= 1'b0;
      request_raw   <= 1'b0;
    end else begin
      request_valid <= test.valid;
      request_read  <= issue_read;
      request_write <= issue_write;
      request_raw   <= test.valid && test.raw_view;
    end
  end

  // The fields load every clock, so the late issue decision reaches only the four flags above
  always_ff @(posedge clk) begin
    request <= '{
        write_polarity: test.polarity,
        expect_polarity: (test.kind == OP_KIND_RDW) ? !test.polarity : test.polarity,
        row: test.row[ADDR_BITS-1:0],
        element: test.element,
        op: test.op,
        bp_pending: test.bp_pending,
        last: test.last
    };
  end

  // The run settings only change between runs, so this copy settles long before the first
  // operation and keeps the sequencer's registers off the wide pattern logic.
  always_ff @(posedge clk) begin
    if (rst) begin
      background      <= BG_SOLID;
      background_word <= '0;
    end else begin
      background      <= test.background;
      background_word <= test.background_word;
    end
  end

  // A copy of the ECC-view setting, kept like the background
  logic view_ecc;

  if (ECC) begin : g_ecc_setting
    always_ff @(posedge clk) begin
      if (rst) begin
        view_ecc <= 1'b0;
      end else begin
        view_ecc <= test.ecc_view;
      end
    end
  end else begin : g_plain_setting
    assign view_ecc = 1'b0;
  end

  // WRITE PATTERN
  phys_t test_pattern;

  tmb_background #(
      .BITS(PHYS_BITS)
  ) write_background (
      .background(background),
      .background_word(background_word),
      .row_odd(request.row[0]),
      .polarity(request.write_polarity),
      .pattern(test_pattern)
  );

  // REQUEST SELECT
  // The registered operation owns the RAM ports. Functional requests are ignored for the whole
  // time test_active is high.
  logic              read_request;
  logic              read_enable;
  logic              write_request;
  addr_t             read_addr;
  addr_t             write_addr;
  logic  [WIDTH-1:0] logical_write;

  assign read_request  = request_valid ? request_read : func_read && !active;
  assign write_request = request_valid ? request_write : func_write && !active;
  assign read_addr     = request_valid ? request.row : func_read_addr[ADDR_BITS-1:0];
  assign write_addr    = request_valid ? request.row : func_write_addr[ADDR_BITS-1:0];

  // The functional data of an ECC array goes through the encoder, so only test patterns take the
  // plain steering there
  if (ECC) begin : g_ecc_select
    assign logical_write = test_pattern[WIDTH-1:0];
  end else begin : g_plain_select
    assign logical_write = request_valid ? test_pattern[WIDTH-1:0] : func_write_data[WIDTH-1:0];
  end

  // A single-port array takes the write when both requests meet
  assign read_enable = TWO_PORT ? read_request : read_request && !write_request;

  // COLUMN STEERING
  phys_t             map_write;
  phys_t             steered_write;
  phys_t             write_data;
  phys_t             read_source;
  logic  [WIDTH-1:0] logical_read;

  tmb_repair_map #(
      .WIDTH(WIDTH)
  ) column_map (
      .col0(repair.col0),
      .col1(repair.col1),
      .write_logical(logical_write),
      .write_physical(map_write),
      .read_physical(read_source),
      .read_logical(logical_read)
  );

  // ENCODER AND INJECTION
  // Functional writes and ECC-view test writes store code words. Raw-view and repaired-view test
  // writes store the background on every stored column, as on any other array.
  logic inject_write;

  if (ECC) begin : g_ecc_write
    logic                  request_ecc;  // ECC-view operation in the request register
    logic  [DATA_BITS-1:0] data_write;
    phys_t                 coded_write;

    always_ff @(posedge clk) begin
      if (rst) begin
        request_ecc <= 1'b0;
      end else begin
        request_ecc <= test.valid && test.ecc_view;
      end
    end

    // Background bit b of the data is bit b of the stored-column pattern
    assign data_write = request_valid ? test_pattern[DATA_BITS-1:0] :
        func_write_data[DATA_BITS-1:0];

    assign inject_write = write_request && ecc.inject.mode != INJECT_OFF &&
        (request_valid ? request_ecc && ecc.inject.test : ecc.inject.functional);

    tmb_ecc_write #(
        .WIDTH(WIDTH)
    ) encoder (
        .col0(repair.col0),
        .col1(repair.col1),
        .data(data_write),
        .inject_valid({ecc.inject.valid1, ecc.inject.valid0}),
        .inject_column({ecc.inject.column1, ecc.inject.column0}),
        .inject_write(inject_write),
        .physical(coded_write)
    );

    assign steered_write = (request_valid && !request_ecc) ? map_write : coded_write;
  end else begin : g_plain_write
    assign inject_write  = 1'b0;
    assign steered_write = map_write;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_inject;
    assign unused_inject = ^ecc.inject;
    // verilator lint_on UNUSEDSIGNAL
  end

  assign ecc.inject_taken = inject_write;
  assign write_data = request_raw ? test_pattern : steered_write;

  // SPARE ROWS
  logic read_hit;
  logic read_index;
  logic write_hit;
  logic write_index;
  logic spare_read;
  logic spare_read_index;
  logic spare_write;
  logic spare_write_index;

  tmb_spare_cam #(
      .ADDR_BITS(ADDR_BITS)
  ) read_cam (
      .row0 (repair.row0),
      .row1 (repair.row1),
      .row  (read_addr),
      .hit  (read_hit),
      .index(read_index)
  );

  tmb_spare_cam #(
      .ADDR_BITS(ADDR_BITS)
  ) write_cam (
      .row0 (repair.row0),
      .row1 (repair.row1),
      .row  (write_addr),
      .hit  (write_hit),
      .index(write_index)
  );

  // The raw view runs spare row j with main row j, the repaired view takes the CAM's choice
  assign spare_read        = request_raw ? read_addr[ADDR_BITS-1:1] == '0 : read_hit;
  assign spare_read_index  = request_raw ? read_addr[0] : read_index;
  assign spare_write       = request_raw ? write_addr[ADDR_BITS-1:1] == '0 : write_hit;
  assign spare_write_index = request_raw ? write_addr[0] : write_index;

  // SPARE ROW ACCESS
  logic  spare_read_enable;
  logic  spare_read_addr;
  logic  spare_write_enable;
  logic  spare_write_addr;
  phys_t spare_write_data;

  if (LATENCY == 2) begin : g_spare_late
    // The spare-row RAM runs a clock behind the main RAM, from registered CAM decisions, and its
    // read data takes the place of the output register. Reads and writes stay in order because
    // both move by the same clock. These registers load in reset like the functional ports.
    always_ff @(posedge clk) begin
      spare_read_enable  <= read_enable && spare_read;
      spare_read_addr    <= spare_read_index;
      spare_write_enable <= write_request && spare_write;
      spare_write_addr   <= spare_write_index;
      spare_write_data   <= write_data;
    end
  end else begin : g_spare_direct
    assign spare_read_enable  = read_enable && spare_read;
    assign spare_read_addr    = spare_read_index;
    assign spare_write_enable = write_request && spare_write;
    assign spare_write_addr   = spare_write_index;
    assign spare_write_data   = write_data;
  end

  // RAMS
  phys_t main_ram_data;
  phys_t spare_ram_data;

  if (TWO_PORT) begin : g_two_port
    tmb_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(PHYS_BITS),
        .ADDR_BITS(ADDR_BITS)
    ) main_ram (
        .clk(clk),
        .read(read_enable),
        .read_addr(read_addr),
        .read_data(main_ram_data),
        .write(write_request),
        .write_addr(write_addr),
        .write_data(write_data)
    );

    tmb_ram_1r1w #(
        .DEPTH(2),
        .WIDTH(PHYS_BITS),
        .ADDR_BITS(1)
    ) spare_ram (
        .clk(clk),
        .read(spare_read_enable),
        .read_addr(spare_read_addr),
        .read_data(spare_ram_data),
        .write(spare_write_enable),
        .write_addr(spare_write_addr),
        .write_data(spare_write_data)
    );
  end else begin : g_single_port
    tmb_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(PHYS_BITS),
        .ADDR_BITS(ADDR_BITS)
    ) main_ram (
        .clk(clk),
        .enable(read_enable || write_request),
        .write(write_request),
        .addr(write_request ? write_addr : read_addr),
        .write_data(write_data),
        .read_data(main_ram_data)
    );

    tmb_ram_1p #(
        .DEPTH(2),
        .WIDTH(PHYS_BITS),
        .ADDR_BITS(1)
    ) spare_ram (
        .clk(clk),
        .enable(spare_read_enable || spare_write_enable),
        .write(spare_write_enable),
        .addr(spare_write_enable ? spare_write_addr : spare_read_addr),
        .write_data(spare_write_data),
        .read_data(spare_ram_data)
    );
  end

  // READ DATA ALIGNMENT
  logic  spare_select_ram;
  logic  spare_select;
  phys_t main_data;
  phys_t spare_data;

  always_ff @(posedge clk) begin
    if (rst) begin
      spare_select_ram <= 1'b0;
    end else begin
      if (read_enable) begin
        spare_select_ram <= !request_raw && read_hit;
      end
    end
  end

  if (LATENCY == 2) begin : g_output_register
    logic read_done;

    // The output registers load only after a read, so read data is held like the RAM's own. A
    // functional read in reset still returns its data, so the reset does not stop this stage.
    always_ff @(posedge clk) begin
      read_done <= read_enable;
      if (read_done) begin
        spare_select <= spare_select_ram;
      end else if (rst) begin
        spare_select <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (read_done) begin
        main_data <= main_ram_data;
      end
    end

    assign spare_data = spare_ram_data;
  end else begin : g_direct
    assign spare_select = spare_select_ram;
    assign main_data    = main_ram_data;
    assign spare_data   = spare_ram_data;
  end

  assign read_source = spare_select ? spare_data : main_data;

  assign test_active = active;

  // TEST TAGS ALIGNED WITH THE READ DATA
  typedef struct packed {
    logic                     read;
    logic                     polarity;
    addr_t                    row;
    logic [ELEMENT_BITS-1:0]  element;
    logic [OP_INDEX_BITS-1:0] op;
    logic [BREAKPOINTS-1:0]   bp_pending;
    logic                     last;
    logic                     spare_hit;
    logic                     spare_valid;
  } tag_t;

  logic [LATENCY:0] stage_valid;
  tag_t             stage_tag   [LATENCY+1];

  assign stage_valid[0] = request_valid;
  assign stage_tag[0] = '{
          read: request_read,
          polarity: request.expect_polarity,
          row: request.row,
          element: request.element,
          op: request.op,
          bp_pending: request.bp_pending,
          last: request.last,
          spare_hit: read_hit,
          spare_valid: request.row[ADDR_BITS-1:1] == '0
      };

  for (genvar k = 1; k <= LATENCY; k++) begin : g_stage
    always_ff @(posedge clk) begin
      if (rst) begin
        stage_valid[k] <= 1'b0;
      end else begin
        stage_valid[k] <= stage_valid[k-1];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[k-1]) begin
        stage_tag[k] <= stage_tag[k-1];
      end
    end
  end

  // ECC-VIEW DECODE STAGE
  // An ECC-view read is compared one clock after its data, from the decode register
  logic ecc_stage_valid;
  tag_t ecc_stage_tag;
  logic compare_valid;
  tag_t compare_tag;

  if (ECC) begin : g_ecc_stage
    always_ff @(posedge clk) begin
      if (rst) begin
        ecc_stage_valid <= 1'b0;
      end else begin
        ecc_stage_valid <= view_ecc && stage_valid[LATENCY] && stage_tag[LATENCY].read;
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[LATENCY]) begin
        ecc_stage_tag <= stage_tag[LATENCY];
      end
    end
  end else begin : g_plain_stage
    assign ecc_stage_valid = 1'b0;
    assign ecc_stage_tag   = '0;
  end

  assign compare_tag   = view_ecc ? ecc_stage_tag : stage_tag[LATENCY];
  assign compare_valid = (view_ecc ? ecc_stage_valid : stage_valid[LATENCY]) && compare_tag.read;

  // DECODE AND FUNCTIONAL OUTPUTS
  logic             [     DATA_BITS-1:0] decoded_data;
  ecc_code_status_t [MAX_CODE_WORDS-1:0] decoded_status;

  if (ECC) begin : g_ecc_read
    logic corrected;
    logic uncorrectable;

    tmb_ecc_read #(
        .ADDR_BITS(ADDR_BITS),
        .WIDTH    (WIDTH),
        .LATENCY  (LATENCY)
    ) decoder (
        .clk            (clk),
        .rst            (rst),
        .functional_read(read_enable && !request_valid),
        .functional_row (read_addr),
        .repair_change  (ctrl.repair_write || chain_update),
        .events_enable  (ecc.events_enable),
        .read_data      (logical_read),
        .spare          (spare_select),
        .test_read      (view_ecc && stage_valid[LATENCY] && stage_tag[LATENCY].read),
        .test_row       (stage_tag[LATENCY].row),
        .data           (decoded_data),
        .status         (decoded_status),
        .event_valid    (ecc.event_valid),
        .event_data     (ecc.event_data)
    );

    always_comb begin
      corrected     = 1'b0;
      uncorrectable = 1'b0;
      for (int k = 0; k < CODE_WORDS; k++) begin
        corrected     = corrected || decoded_status[k].result == ECC_CORRECTED;
        uncorrectable = uncorrectable || decoded_status[k].result == ECC_UNCORRECTABLE;
      end
    end

    assign func_read_data          = active ? '0 : MAX_DATA_BITS'(decoded_data);
    assign func_read_corrected     = !active && corrected;
    assign func_read_uncorrectable = !active && uncorrectable;
  end else begin : g_plain_read
    assign decoded_data            = '0;
    assign decoded_status          = '0;
    assign func_read_data          = active ? '0 : MAX_DATA_BITS'(logical_read);
    assign func_read_corrected     = 1'b0;
    assign func_read_uncorrectable = 1'b0;
    assign ecc.event_valid         = 1'b0;
    assign ecc.event_data          = '0;
  end

  // COMPARE
  logic compare_busy;

  tmb_compare #(
      .WIDTH(WIDTH),
      .ADDR_BITS(ADDR_BITS),
      .ECC(ECC)
  ) compare (
      .clk(clk),
      .rst(rst),
      .raw_view(test.raw_view),
      .ecc_view(test.ecc_view),
      .background(test.background),
      .background_word(test.background_word),
      .read_valid(compare_valid),
      .polarity(compare_tag.polarity),
      .row(compare_tag.row),
      .element(compare_tag.element),
      .op(compare_tag.op),
      .bp_pending(compare_tag.bp_pending),
      .last(compare_tag.last),
      .spare_hit(compare_tag.spare_hit),
      .spare_valid(compare_tag.spare_valid),
      .main_data(main_data),
      .spare_data(spare_data),
      .logical_data(logical_read),
      .decoded_data(decoded_data),
      .decoded_status(decoded_status),
      .busy(compare_busy),
      .cmp(cmp)
  );

  assign test.busy = (|stage_valid[LATENCY:0]) || ecc_stage_valid || compare_busy;

endmodule
