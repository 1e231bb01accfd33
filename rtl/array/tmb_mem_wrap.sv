// Memory wrapper of one array with test and functional access, repair and the compare pipeline.
module tmb_mem_wrap
  import tmb_pkg::*;
#(
    parameter bit TWO_PORT  = 1'b0,
    parameter int DEPTH     = 64,
    parameter int ADDR_BITS = 6,
    parameter int WIDTH     = 16,
    parameter int LATENCY   = 1
) (
    input logic clk,
    input logic rst,

    // TEST SIDE
    tmb_test_if.wrap      test,
    tmb_cmp_if.wrap       cmp,
    tmb_wrap_ctrl_if.wrap ctrl,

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
    input  logic                     func_write,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [     ROW_BITS-1:0] func_write_addr,
    input  logic [MAX_DATA_BITS-1:0] func_write_data,
    // verilator lint_on UNUSEDSIGNAL
    output logic                     test_active
);

  localparam int PHYS_BITS = WIDTH + 2;

  typedef logic [ADDR_BITS-1:0] addr_t;
  typedef logic [PHYS_BITS-1:0] phys_t;

  // PARAMETER CHECKS
  if (DEPTH != (1 << ADDR_BITS) || ADDR_BITS < 2 || ADDR_BITS > ROW_BITS) begin : g_bad_depth
    $error("tmb_mem_wrap: DEPTH must be 2**ADDR_BITS with ADDR_BITS from 2 to ROW_BITS");
  end
  if (WIDTH < 1 || WIDTH > MAX_DATA_BITS || LATENCY < 1 || LATENCY > 2) begin : g_bad_shape
    $error("tmb_mem_wrap: WIDTH or LATENCY out of range");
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
  assign logical_write = request_valid ? test_pattern[WIDTH-1:0] : func_write_data[WIDTH-1:0];

  // A single-port array takes the write when both requests meet
  assign read_enable   = TWO_PORT ? read_request : read_request && !write_request;

  // COLUMN STEERING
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
      .write_physical(steered_write),
      .read_physical(read_source),
      .read_logical(logical_read)
  );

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

  // FUNCTIONAL OUTPUTS
  assign func_read_data = active ? '0 : MAX_DATA_BITS'(logical_read);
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

  // COMPARE
  logic compare_busy;

  tmb_compare #(
      .WIDTH(WIDTH),
      .ADDR_BITS(ADDR_BITS)
  ) compare (
      .clk(clk),
      .rst(rst),
      .raw_view(test.raw_view),
      .background(test.background),
      .background_word(test.background_word),
      .read_valid(stage_valid[LATENCY] && stage_tag[LATENCY].read),
      .polarity(stage_tag[LATENCY].polarity),
      .row(stage_tag[LATENCY].row),
      .element(stage_tag[LATENCY].element),
      .op(stage_tag[LATENCY].op),
      .bp_pending(stage_tag[LATENCY].bp_pending),
      .last(stage_tag[LATENCY].last),
      .spare_hit(stage_tag[LATENCY].spare_hit),
      .spare_valid(stage_tag[LATENCY].spare_valid),
      .main_data(main_data),
      .spare_data(spare_data),
      .logical_data(logical_read),
      .busy(compare_busy),
      .cmp(cmp)
  );

  assign test.busy = (|stage_valid[LATENCY:0]) || compare_busy;

endmodule
