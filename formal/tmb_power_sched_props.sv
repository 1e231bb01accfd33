module tmb_power_sched_props
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int CHECK = 0,  // 0 budget and accounting, 1 grants, 2 bounded wait
    parameter int GRANT_BOUND = ARRAYS + 3,
    parameter int REACH_WAIT = 5
) (
    input logic                           clk,
    input logic                           rst,
    input logic  [            ARRAYS-1:0] request,
    input logic                           budget_write,
    input logic  [       WEIGHT_BITS-1:0] budget_write_value,
    input logic  [$clog2(ARRAYS / 4)-1:0] rank_write_index,
    input word_t                          rank_write_data,
    input logic                           rank_write
);

  localparam int WAIT_BITS = $clog2(GRANT_BOUND + 2);
  localparam int SUM_BITS = WEIGHT_BITS + 1;

  logic [     ARRAYS-1:0] grant;
  logic [WEIGHT_BITS-1:0] budget;
  logic                   budget_write_done;
  logic                   budget_write_accepted;
  logic [WEIGHT_BITS-1:0] weight_used;
  logic [     ARRAYS-1:0] granted;
  logic [     ARRAYS-1:0] waiting;

  tmb_power_sched dut (
      .clk                  (clk),
      .rst                  (rst),
      .request              (request),
      .grant                (grant),
      .budget               (budget),
      .budget_write         (budget_write),
      .budget_write_value   (budget_write_value),
      .budget_write_done    (budget_write_done),
      .budget_write_accepted(budget_write_accepted),
      .rank_write           (rank_write),
      .rank_write_index     (rank_write_index),
      .rank_write_data      (rank_write_data),
      .weight_used          (weight_used),
      .granted              (granted),
      .waiting              (waiting)
  );

  function automatic int array_weight(int array);
    return (SLOT_WIDTH[array%SLOTS] + 2) * (SLOT_TWO_PORT[array%SLOTS] ? 2 : 1);
  endfunction

  // RESET AT START
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // WEIGHT SUMS
  logic [SUM_BITS-1:0] holder_weight;
  logic [SUM_BITS-1:0] grant_weight;

  always_comb begin
    holder_weight = SUM_BITS'(dut.release_weight);
    grant_weight  = '0;
    for (int a = 0; a < ARRAYS; a++) begin
      if (dut.held[a] || dut.release_pending[a]) begin
        holder_weight += SUM_BITS'(array_weight(a));
      end
      if (grant[a]) begin
        grant_weight += SUM_BITS'(array_weight(a));
      end
    end
  end

  // SERVED SINCE LAST REQUEST DROP
  logic [ARRAYS-1:0] served;
  logic [ARRAYS-1:0] grant_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      served <= '0;
      grant_last <= '0;
    end else begin
      served <= (served & request) | grant;
      grant_last <= grant;
    end
  end

  // BOUNDED WAIT
  // One array is watched from a clock where it waits and its weight fits what is left of the
  // budget. While watched it keeps its request, no other array starts to wait and the budget
  // is not written, so it is the only candidate.
  logic [ARRAYS-1:0] watch_start;
  logic [ARRAYS-1:0] watched;
  logic [WAIT_BITS-1:0] wait_cycles[ARRAYS];

  always_comb begin
    for (int a = 0; a < ARRAYS; a++) begin
      watch_start[a] = waiting == (ARRAYS'(1) << a) && grant == '0 && !budget_write &&
          !dut.budget_pending &&
          SUM_BITS'(weight_used) + SUM_BITS'(array_weight(a)) <= SUM_BITS'(budget);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      watched <= '0;
      for (int a = 0; a < ARRAYS; a++) begin
        wait_cycles[a] <= '0;
      end
    end else begin
      for (int a = 0; a < ARRAYS; a++) begin
        if (grant[a]) begin
          watched[a] <= 1'b0;
          wait_cycles[a] <= '0;
        end else if (watched[a] || (watch_start[a] && watched == '0)) begin
          watched[a] <= 1'b1;
          if (wait_cycles[a] != '1) begin
            wait_cycles[a] <= wait_cycles[a] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (CHECK == 2 && started && !rst && watched != '0) begin
      assume (!budget_write);
      for (int a = 0; a < ARRAYS; a++) begin
        if (watched[a]) begin
          assume (request[a]);
        end else begin
          assume (!request[a] || dut.held[a]);
        end
      end
    end
  end

  // INVARIANTS
  // These make the budget and wait properties inductive. A grant leaves only in phase 0, goes to
  // an array that neither holds nor releases, and a phase 1 fit of a slot still holds for used.
  function automatic int max_array_weight();
    int weight;
    weight = 0;
    for (int a = 0; a < ARRAYS; a++) begin
      if (array_weight(a) > weight) begin
        weight = array_weight(a);
      end
    end
    return weight;
  endfunction

  logic [ARRAYS-1:0] slot_fit_valid;

  always_comb begin
    for (int a = 0; a < ARRAYS; a++) begin
      slot_fit_valid[a] = !dut.slot_fits[a%SLOTS] ||
          SUM_BITS'(weight_used) + SUM_BITS'(array_weight(a)) <= SUM_BITS'(budget);
    end
  end

  always_ff @(posedge clk) begin
    if (started && !rst && CHECK != 1) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert (SUM_BITS'(dut.grant_weight) == grant_weight);
      assert (!dut.phase || grant == '0);
      assert ((grant & (dut.held | dut.release_pending)) == '0);
      assert ((dut.held & dut.release_pending) == '0);
      assert (int'(dut.release_weight) <= max_array_weight());
      if (dut.phase) begin
        assert (slot_fit_valid == '1);
      end
    end
  end

  // WAIT INVARIANTS
  // While an array releases, every clock applies one release at or below its index, and only the
  // arrays below it that hold can add such a release later. Once it has no release pending it is
  // granted in the next phase 1 clock, because its slot fit holds from the clock it started.
  int blockers [ARRAYS];
  int remaining[ARRAYS];

  always_comb begin
    for (int a = 0; a < ARRAYS; a++) begin
      blockers[a] = 0;
      for (int b = 0; b <= a; b++) begin
        if (dut.release_pending[b] || (b < a && dut.held[b])) begin
          blockers[a] += 1;
        end
      end
      if (grant[a]) begin
        remaining[a] = 0;
      end else if (dut.release_pending[a]) begin
        remaining[a] = blockers[a] + 2;
      end else begin
        remaining[a] = dut.phase ? 1 : 2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (CHECK == 2 && started && !rst) begin
      assert ((watched & (watched - 1'b1)) == '0);
      for (int a = 0; a < ARRAYS; a++) begin
        if (watched[a]) begin
          assert (!dut.held[a]);
          assert (!dut.budget_pending);
          assert ((grant & ~(ARRAYS'(1) << a)) == '0);
          assert (SUM_BITS'(weight_used) + SUM_BITS'(array_weight(a)) <= SUM_BITS'(budget));
          assert (!dut.phase || dut.slot_fits[a%SLOTS]);
          assert (wait_cycles[a] != '0);
          assert (int'(wait_cycles[a]) + remaining[a] <= GRANT_BOUND);
        end else begin
          assert (wait_cycles[a] == '0);
        end
      end
    end
  end

  // REACH
  // A watched array is granted after waiting behind releases, so the wait proof is not vacuous
  logic long_wait_grant;

  always_comb begin
    long_wait_grant = 1'b0;
    for (int a = 0; a < ARRAYS; a++) begin
      if (grant[a] && int'(wait_cycles[a]) >= REACH_WAIT) begin
        long_wait_grant = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (CHECK == 2 && started && !rst) begin
      cover (long_wait_grant);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      if (CHECK != 1) begin
        assert (weight_used <= budget);
        assert (SUM_BITS'(weight_used) + grant_weight <= SUM_BITS'(budget));
        assert (SUM_BITS'(weight_used) == holder_weight);
      end
      if (CHECK == 1) begin
        assert ((grant & (grant - 1'b1)) == '0);
        assert (grant_last == '0 || grant == '0);
        assert ((grant & served) == '0);
      end
      if (CHECK == 2) begin
        for (int a = 0; a < ARRAYS; a++) begin
          assert (int'(wait_cycles[a]) <= GRANT_BOUND);
        end
      end
    end
  end

endmodule
