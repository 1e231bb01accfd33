// Compare order, syndrome width, functional isolation and ECC properties of tmb_mem_wrap.
module tmb_mem_wrap_checker
  import tmb_pkg::*;
#(
    parameter int ADDR_BITS = 6,
    parameter int WIDTH     = 16,
    parameter int LATENCY   = 1,
    parameter bit ECC       = 1'b0
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         active,
    input logic                         raw_view,
    input logic                         ecc_view,
    input logic                         valid,
    input op_kind_e                     kind,
    input logic                         busy,
    input logic                         request_valid,
    input logic                         read_request,
    input logic                         write_request,
    input logic                         cmp_valid,
    input logic                         cmp_spare_hit,
    input logic                         main_fail,
    input logic     [MAX_PHYS_BITS-1:0] main_syndrome,
    input logic                         spare_valid,
    input logic                         spare_fail,
    input logic     [MAX_PHYS_BITS-1:0] spare_syndrome,
    input logic     [MAX_DATA_BITS-1:0] func_read_data,
    input logic                         func_read_corrected,
    input logic                         func_read_uncorrectable,
    input logic                         repair_write,
    input repair_t                      repair_value,
    input repair_t                      repair_active,
    input logic                         chain_update,

    // ECC
    input logic                                  cmp_ecc_view,
    input ecc_code_status_t [MAX_CODE_WORDS-1:0] cmp_ecc_code,
    input logic                                  event_valid,
    input ecc_event_t                            event_data,
    input logic                                  inject_taken,
    input inject_mode_e                          inject_mode,
    input logic                                  inject_functional,
    input logic                                  inject_test,
    input logic                                  func_write
);

  localparam int RESULT_DELAY = LATENCY + 3;  // request register, RAM, two compare stages
  localparam int CODE_WORDS = ECC ? WIDTH / ECC_CODE_BITS : 1;
  localparam int DATA_BITS = ECC ? CODE_WORDS * ECC_DATA_BITS : WIDTH;

  function automatic logic [MAX_PHYS_BITS-1:0] low_ones(int count);
    logic [MAX_PHYS_BITS-1:0] mask;
    for (int i = 0; i < MAX_PHYS_BITS; i++) begin
      mask[i] = i < count;
    end
    return mask;
  endfunction

  localparam logic [MAX_PHYS_BITS-1:0] LOGICAL_MASK = low_ones(WIDTH);
  localparam logic [MAX_PHYS_BITS-1:0] DATA_MASK = low_ones(DATA_BITS);
  localparam logic [MAX_PHYS_BITS-1:0] PHYSICAL_MASK = low_ones(WIDTH + 2);

  logic       read_issue;
  logic [3:0] pending;  // reads issued and not yet on the compare output

  assign read_issue = valid && kind != OP_KIND_WRITE;

  logic logical_only;  // nothing above the data width
  logic physical_only;  // nothing above the two spare columns
  logic function_clean;

  assign logical_only   = (main_syndrome & ~LOGICAL_MASK) == '0 && spare_syndrome == '0;
  assign physical_only  = (main_syndrome & ~PHYSICAL_MASK) == '0;
  assign function_clean = (func_read_data & ~DATA_MASK[MAX_DATA_BITS-1:0]) == '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= '0;
    end else begin
      pending <= pending + {3'b000, read_issue} - {3'b000, cmp_valid};
    end
  end

  // ORDER AND LATENCY
  assert property (@(posedge clk) disable iff (rst) cmp_valid |-> pending != '0)
  else $error("tmb_mem_wrap: compare result without a read");

  assert property (@(posedge clk) disable iff (rst)
      read_issue && !ecc_view |-> ##RESULT_DELAY cmp_valid)
  else $error("tmb_mem_wrap: compare result late or lost");

  // The ECC view decodes into a register ahead of the compare
  assert property (@(posedge clk) disable iff (rst)
      read_issue && ecc_view |-> ##(RESULT_DELAY + 1) cmp_valid)
  else $error("tmb_mem_wrap: ECC-view compare result late or lost");

  assert property (@(posedge clk) disable iff (rst) !busy |-> pending == {3'b000, cmp_valid})
  else $error("tmb_mem_wrap: idle with reads in the pipeline");

  assert property (@(posedge clk) disable iff (rst) valid |-> active)
  else $error("tmb_mem_wrap: test operation while not active");

  // REQUEST REGISTER
  assert property (@(posedge clk) disable iff (rst) valid |=> request_valid)
  else $error("tmb_mem_wrap: issued operation missing from the request register");

  assert property (@(posedge clk) disable iff (rst) request_valid |-> $past(valid) && active)
  else $error("tmb_mem_wrap: request register holds an operation that was not issued");

  assert property (@(posedge clk) disable iff (rst)
      active && !request_valid |-> !read_request && !write_request)
  else $error("tmb_mem_wrap: functional request reached the RAM while the test is active");

  assert property (@(posedge clk) disable iff (rst) active && $past(
      active
  ) |-> $stable(
      raw_view
  ) && $stable(
      ecc_view
  ))
  else $error("tmb_mem_wrap: view changed during a run");

  // SYNDROMES
  logic code_uncorrectable;  // some code word of the result is uncorrectable

  always_comb begin
    code_uncorrectable = 1'b0;
    for (int k = 0; k < MAX_CODE_WORDS; k++) begin
      code_uncorrectable = code_uncorrectable || cmp_ecc_code[k].result == ECC_UNCORRECTABLE;
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      cmp_valid && !cmp_ecc_view |->
      main_fail == (|main_syndrome) && spare_fail == (|spare_syndrome))
  else $error("tmb_mem_wrap: fail flag does not match its syndrome");

  assert property (@(posedge clk) disable iff (rst)
      cmp_valid && cmp_ecc_view |->
      main_fail == (|main_syndrome || code_uncorrectable) && !spare_fail)
  else $error("tmb_mem_wrap: ECC-view fail flag does not match its syndrome and code words");

  assert property (@(posedge clk) disable iff (rst)
      cmp_valid && !raw_view |-> logical_only && !spare_valid)
  else $error("tmb_mem_wrap: repaired-view syndrome above the width");

  assert property (@(posedge clk) disable iff (rst)
      cmp_valid && cmp_ecc_view |-> (main_syndrome & ~DATA_MASK) == '0)
  else $error("tmb_mem_wrap: ECC-view syndrome above the data bits");

  assert property (@(posedge clk) disable iff (rst)
      cmp_valid && raw_view |-> physical_only && !cmp_spare_hit)
  else $error("tmb_mem_wrap: raw-view syndrome above the physical width");

  // FUNCTIONAL ISOLATION
  assert property (@(posedge clk) disable iff (rst)
      active |-> func_read_data == '0 && !func_read_corrected && !func_read_uncorrectable)
  else $error("tmb_mem_wrap: functional read data while the test is active");

  assert property (@(posedge clk) disable iff (rst) function_clean)
  else $error("tmb_mem_wrap: functional read data above the width");

  // REPAIR REGISTER
  assert property (@(posedge clk) disable iff (rst)
      repair_write && !chain_update |=> repair_active == $past(
      repair_value
  ))
  else $error("tmb_mem_wrap: repair write lost");

  // ECC RESULTS
  assert property (@(posedge clk) disable iff (rst)
      cmp_valid |-> cmp_ecc_view == ecc_view && (cmp_ecc_view || cmp_ecc_code == '0))
  else $error("tmb_mem_wrap: code word results outside the ECC view");

  // A code word reports a result only with its syndrome, and none beyond the array's code words
  function automatic logic code_consistent(ecc_code_status_t [MAX_CODE_WORDS-1:0] code);
    for (int k = 0; k < MAX_CODE_WORDS; k++) begin
      if (k >= CODE_WORDS && code[k] != '0) return 1'b0;
      if ((code[k].syndrome == '0) != (code[k].result == ECC_NONE)) return 1'b0;
      if (code[k].result != ECC_NONE && code[k].result != ECC_CORRECTED &&
          code[k].result != ECC_UNCORRECTABLE) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  assert property (@(posedge clk) disable iff (rst) cmp_valid |-> code_consistent(cmp_ecc_code))
  else $error("tmb_mem_wrap: compare result with an inconsistent code word");

  // SYNDROME EVENTS
  logic event_syndrome;
  logic event_consistent;
  logic [LATENCY+1:0] change_history;  // bit k: a repair change or reset k + 1 clocks ago

  always_comb begin
    event_syndrome = 1'b0;
    for (int k = 0; k < MAX_CODE_WORDS; k++) begin
      event_syndrome = event_syndrome || event_data.code[k].syndrome != '0;
    end
  end

  assign event_consistent = code_consistent(event_data.code);

  always_ff @(posedge clk) begin
    change_history <= {change_history[LATENCY:0], rst || repair_write || chain_update};
  end

  assert property (@(posedge clk) disable iff (rst)
      event_valid |-> event_syndrome && event_consistent)
  else $error("tmb_mem_wrap: syndrome event without a nonzero syndrome");

  // The event of a read presented LATENCY + 2 clocks ago, whose data left the decode register in
  // the last clock
  assert property (@(posedge clk) disable iff (rst)
      event_valid && event_data.source == ECC_SOURCE_FUNCTIONAL |-> change_history == '0)
  else $error("tmb_mem_wrap: functional event across a change of the repair register");

  assert property (@(posedge clk) disable iff (rst)
      event_valid && event_data.source == ECC_SOURCE_TEST |-> active && ecc_view)
  else $error("tmb_mem_wrap: test event outside an ECC-view run");

  assert property (@(posedge clk) disable iff (rst)
      event_valid |-> ROW_BITS'(event_data.row[ADDR_BITS-1:0]) == event_data.row)
  else $error("tmb_mem_wrap: event row above the address width");

  // No repair change lies between the read and its event, so the register still names the spare
  assert property (@(posedge clk) disable iff (rst)
      event_valid && event_data.spare |-> repair_active.row0.valid || repair_active.row1.valid)
  else $error("tmb_mem_wrap: event from a spare row that no repair names");

  // INJECTION
  assert property (@(posedge clk) disable iff (rst)
      inject_taken |-> write_request && inject_mode != INJECT_OFF)
  else $error("tmb_mem_wrap: injection taken without a write");

  assert property (@(posedge clk) disable iff (rst)
      inject_taken && request_valid |-> ecc_view && inject_test)
  else $error("tmb_mem_wrap: injection taken by a raw-view or repaired-view test write");

  assert property (@(posedge clk) disable iff (rst)
      inject_taken && !request_valid |-> inject_functional && func_write && !active)
  else $error("tmb_mem_wrap: injection taken by an ignored functional write");

  // ARRAYS WITH AND WITHOUT ECC
  if (ECC) begin : g_ecc
    assert property (@(posedge clk) disable iff (rst)
        !active && func_write && inject_functional && inject_mode != INJECT_OFF |-> inject_taken)
    else $error("tmb_mem_wrap: functional write missed the injection");
  end else begin : g_plain
    assert property (@(posedge clk) disable iff (rst)
        !ecc_view && !event_valid && !inject_taken && !func_read_corrected &&
        !func_read_uncorrectable)
    else $error("tmb_mem_wrap: ECC view, event, injection or flag on an array without ECC");
  end

endmodule

bind tmb_mem_wrap tmb_mem_wrap_checker #(
    .ADDR_BITS(ADDR_BITS),
    .WIDTH    (WIDTH),
    .LATENCY  (LATENCY),
    .ECC      (ECC)
) mem_wrap_checker (
    .clk(clk),
    .rst(rst),
    .active(test.active),
    .raw_view(test.raw_view),
    .ecc_view(test.ecc_view),
    .valid(test.valid),
    .kind(test.kind),
    .busy(test.busy),
    .request_valid(request_valid),
    .read_request(read_request),
    .write_request(write_request),
    .cmp_valid(cmp.valid),
    .cmp_spare_hit(cmp.spare_hit),
    .main_fail(cmp.main_fail),
    .main_syndrome(cmp.main_syndrome),
    .spare_valid(cmp.spare_valid),
    .spare_fail(cmp.spare_fail),
    .spare_syndrome(cmp.spare_syndrome),
    .func_read_data(func_read_data),
    .func_read_corrected(func_read_corrected),
    .func_read_uncorrectable(func_read_uncorrectable),
    .repair_write(ctrl.repair_write),
    .repair_value(ctrl.repair_value),
    .repair_active(ctrl.repair_active),
    .chain_update(chain_update),
    .cmp_ecc_view(cmp.ecc_view),
    .cmp_ecc_code(cmp.ecc_code),
    .event_valid(ecc.event_valid),
    .event_data(ecc.event_data),
    .inject_taken(ecc.inject_taken),
    .inject_mode(ecc.inject.mode),
    .inject_functional(ecc.inject.functional),
    .inject_test(ecc.inject.test),
    .func_write(func_write)
);
