// Compare order, syndrome width and functional isolation properties of tmb_mem_wrap.
module tmb_mem_wrap_checker
  import tmb_pkg::*;
#(
    parameter int WIDTH   = 16,
    parameter int LATENCY = 1
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         active,
    input logic                         raw_view,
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
    input logic                         repair_write,
    input repair_t                      repair_value,
    input repair_t                      repair_active,
    input logic                         chain_update
);

  localparam int RESULT_DELAY = LATENCY + 3;  // request register, RAM, two compare stages

  function automatic logic [MAX_PHYS_BITS-1:0] low_ones(int count);
    logic [MAX_PHYS_BITS-1:0] mask;
    for (int i = 0; i < MAX_PHYS_BITS; i++) begin
      mask[i] = i < count;
    end
    return mask;
  endfunction

  localparam logic [MAX_PHYS_BITS-1:0] LOGICAL_MASK = low_ones(WIDTH);
  localparam logic [MAX_PHYS_BITS-1:0] PHYSICAL_MASK = low_ones(WIDTH + 2);

  logic       read_issue;
  logic [3:0] pending;  // reads issued and not yet on the compare output

  assign read_issue = valid && kind != OP_KIND_WRITE;

  logic logical_only;  // nothing above the data width
  logic physical_only;  // nothing above the two spare columns
  logic function_clean;

  assign logical_only   = (main_syndrome & ~LOGICAL_MASK) == '0 && spare_syndrome == '0;
  assign physical_only  = (main_syndrome & ~PHYSICAL_MASK) == '0;
  assign function_clean = (func_read_data & ~LOGICAL_MASK[MAX_DATA_BITS-1:0]) == '0;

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

  assert property (@(posedge clk) disable iff (rst) read_issue |-> ##RESULT_DELAY cmp_valid)
  else $error("tmb_mem_wrap: compare result late or lost");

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

  assert property (@(posedge clk) disable iff (rst) active && $past(active) |-> $stable(raw_view))
  else $error("tmb_mem_wrap: view changed during a run");

  // SYNDROMES
  assert property (@(posedge clk) disable iff (rst)
      cmp_valid |-> main_fail == (|main_syndrome) && spare_fail == (|spare_syndrome))
  else $error("tmb_mem_wrap: fail flag does not match its syndrome");

  assert property (@(posedge clk) disable iff (rst)
      cmp_valid && !raw_view |-> logical_only && !spare_valid)
  else $error("tmb_mem_wrap: repaired-view syndrome above the width");

  assert property (@(posedge clk) disable iff (rst)
      cmp_valid && raw_view |-> physical_only && !cmp_spare_hit)
  else $error("tmb_mem_wrap: raw-view syndrome above the physical width");

  // FUNCTIONAL ISOLATION
  assert property (@(posedge clk) disable iff (rst) active |-> func_read_data == '0)
  else $error("tmb_mem_wrap: functional read data while the test is active");

  assert property (@(posedge clk) disable iff (rst) function_clean)
  else $error("tmb_mem_wrap: functional read data above the width");

  // REPAIR REGISTER
  assert property (@(posedge clk) disable iff (rst)
      repair_write && !chain_update |=> repair_active == $past(
      repair_value
  ))
  else $error("tmb_mem_wrap: repair write lost");

endmodule

bind tmb_mem_wrap tmb_mem_wrap_checker #(
    .WIDTH  (WIDTH),
    .LATENCY(LATENCY)
) mem_wrap_checker (
    .clk(clk),
    .rst(rst),
    .active(test.active),
    .raw_view(test.raw_view),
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
    .repair_write(ctrl.repair_write),
    .repair_value(ctrl.repair_value),
    .repair_active(ctrl.repair_active),
    .chain_update(chain_update)
);
