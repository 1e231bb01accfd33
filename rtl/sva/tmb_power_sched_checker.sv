// Budget, accounting and grant properties of tmb_power_sched.
// Checkers read only the fields they check, so unused bits are waived for the whole module.
/* verilator lint_off UNUSEDSIGNAL */
module tmb_power_sched_checker
  import tmb_pkg::*;
  import tmb_build_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
    input logic [     ARRAYS-1:0] request,
    input logic [     ARRAYS-1:0] grant,
    input logic [WEIGHT_BITS-1:0] budget,
    input logic [WEIGHT_BITS-1:0] used,
    input logic [     ARRAYS-1:0] held,
    input logic [     ARRAYS-1:0] release_pending,
    input logic [WEIGHT_BITS-1:0] release_weight,
    input logic                   budget_write_done,
    input logic                   budget_write_accepted,
    input logic [WEIGHT_BITS-1:0] budget_new
);

  function automatic int array_weight(int array);
    return (SLOT_WIDTH[array%SLOTS] + 2) * (SLOT_TWO_PORT[array%SLOTS] ? 2 : 1);
  endfunction

  int expected_used;
  int max_request_weight;

  always_comb begin
    expected_used = int'(release_weight);
    max_request_weight = 0;
    for (int a = 0; a < ARRAYS; a++) begin
      if (held[a] || release_pending[a]) begin
        expected_used += array_weight(a);
      end
      if (request[a] && array_weight(a) > max_request_weight) begin
        max_request_weight = array_weight(a);
      end
    end
  end

  // BUDGET
  assert property (@(posedge clk) disable iff (rst) used <= budget)
  else $error("tmb_power_sched: weight in use %0d above budget %0d", used, budget);

  assert property (@(posedge clk) disable iff (rst) int'(used) == expected_used)
  else $error("tmb_power_sched: weight in use %0d, holders add up to %0d", used, expected_used);

  assert property (@(posedge clk) disable iff (rst)
      budget_write_done && budget_write_accepted |-> int'(budget_new) >= max_request_weight)
  else $error("tmb_power_sched: budget accepted below a started array's weight");

  assert property (@(posedge clk) disable iff (rst)
      budget_write_done && !budget_write_accepted |->
      int'(budget_new) < max_request_weight || budget_new < used)
  else $error("tmb_power_sched: budget refused without a reason");

  // GRANTS
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant))
  else $error("tmb_power_sched: more than one grant in a clock");

  assert property (@(posedge clk) disable iff (rst) grant != '0 |=> grant == '0)
  else $error("tmb_power_sched: grants on consecutive clocks");

  assert property (@(posedge clk) disable iff (rst) (grant & (held | release_pending)) == '0)
  else $error("tmb_power_sched: grant to an array that still holds or releases its weight");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind tmb_power_sched tmb_power_sched_checker power_sched_checker (
    .clk(clk),
    .rst(rst),
    .request(request),
    .grant(grant),
    .budget(budget),
    .used(used),
    .held(held),
    .release_pending(release_pending),
    .release_weight(release_weight),
    .budget_write_done(budget_write_done),
    .budget_write_accepted(budget_write_accepted),
    .budget_new(budget_new)
);
