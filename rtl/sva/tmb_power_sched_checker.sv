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
    input logic                   budget_write,
    input logic                   budget_pending,
    input logic                   budget_write_done,
    input logic                   budget_write_accepted,
    input logic [WEIGHT_BITS-1:0] budget_new
);

  // A lone waiter whose weight fits is granted within this many clocks
  localparam int GRANT_BOUND = ARRAYS + 3;

  function automatic int array_weight(int array);
    return (SLOT_WIDTH[array%SLOTS] + 2) * (SLOT_TWO_PORT[array%SLOTS] ? 2 : 1);
  endfunction

  int expected_used;
  int max_request_weight;
  int grant_in_flight;

  always_comb begin
    expected_used = int'(release_weight);
    max_request_weight = 0;
    grant_in_flight = 0;
    for (int a = 0; a < ARRAYS; a++) begin
      if (held[a] || release_pending[a]) begin
        expected_used += array_weight(a);
      end
      if (grant[a]) begin
        grant_in_flight += array_weight(a);
      end
      if (request[a] && array_weight(a) > max_request_weight) begin
        max_request_weight = array_weight(a);
      end
    end
  end

  // BUDGET
  assert property (@(posedge clk) disable iff (rst) used <= budget)
  else $error("tmb_power_sched: weight in use %0d above budget %0d", used, budget);

  assert property (@(posedge clk) disable iff (rst) int'(used) + grant_in_flight <= int'(budget))
  else
    $error(
        "tmb_power_sched: weight in use %0d and grant in flight %0d above budget %0d",
        used,
        grant_in_flight,
        budget
    );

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

  // One grant for each rise of a request
  logic [ARRAYS-1:0] served;

  always_ff @(posedge clk) begin
    if (rst) begin
      served <= '0;
    end else begin
      served <= (served & request) | grant;
    end
  end

  assert property (@(posedge clk) disable iff (rst) (grant & served) == '0)
  else $error("tmb_power_sched: second grant before the request dropped");

  // BOUNDED WAIT
  // One array is watched from a clock where it waits alone and its weight fits what is left of the
  // budget. The watch ends at its grant, and is dropped if the array lowers its request, another
  // array starts to wait or the budget is written, because the bound covers the lone waiter only.
  logic [ARRAYS-1:0] waiting;
  logic [ARRAYS-1:0] watch_start;
  logic [ARRAYS-1:0] watched;
  int wait_cycles;

  assign waiting = request & ~held;

  always_comb begin
    for (int a = 0; a < ARRAYS; a++) begin
      watch_start[a] = waiting == (ARRAYS'(1) << a) && grant == '0 && !budget_write &&
          !budget_pending && int'(used) + array_weight(a) <= int'(budget);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      watched <= '0;
      wait_cycles <= 0;
    end else if (watched != '0) begin
      if ((grant & watched) != '0 || (request & watched) == '0 || (waiting & ~watched) != '0 ||
          budget_write) begin
        watched <= '0;
        wait_cycles <= 0;
      end else begin
        wait_cycles <= wait_cycles + 1;
      end
    end else if (watch_start != '0) begin
      watched <= watch_start;
      wait_cycles <= 1;
    end
  end

  assert property (@(posedge clk) disable iff (rst) wait_cycles <= GRANT_BOUND)
  else $error("tmb_power_sched: lone waiter not granted within %0d clocks", GRANT_BOUND);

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
    .budget_write(budget_write),
    .budget_pending(budget_pending),
    .budget_write_done(budget_write_done),
    .budget_write_accepted(budget_write_accepted),
    .budget_new(budget_new)
);
