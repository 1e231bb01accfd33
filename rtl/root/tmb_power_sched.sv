// Power scheduler: grants waiting arrays under the programmable budget, one every two clocks.
module tmb_power_sched
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    localparam int RANK_WORDS = ARRAYS / 4,
    localparam int RANK_INDEX_BITS = $clog2(RANK_WORDS)
) (
    input logic clk,
    input logic rst,

    // ARRAYS
    input  logic [     ARRAYS-1:0] request,
    output logic [     ARRAYS-1:0] grant,
    output logic [WEIGHT_BITS-1:0] budget,

    // SETTINGS
    input  logic                        budget_write,
    input  logic  [    WEIGHT_BITS-1:0] budget_write_value,
    output logic                        budget_write_done,
    output logic                        budget_write_accepted,
    input  logic                        rank_write,
    input  logic  [RANK_INDEX_BITS-1:0] rank_write_index,
    input  word_t                       rank_write_data,

    // STATUS
    output logic [WEIGHT_BITS-1:0] weight_used,
    output logic [     ARRAYS-1:0] granted,
    output logic [     ARRAYS-1:0] waiting
);

  localparam int SUM_BITS = WEIGHT_BITS + 1;
  localparam int RANKS_PER_WORD = 4;

  typedef logic [WEIGHT_BITS-1:0] weight_t;
  typedef logic [RANK_BITS-1:0] rank_t;

  function automatic weight_t slot_weight(logic [SLOT_BITS-1:0] slot);
    return WEIGHT_BITS'((SLOT_WIDTH[slot] + 2) * (SLOT_TWO_PORT[slot] ? 2 : 1));
  endfunction

  function automatic rank_t slot_rank_reset(logic [SLOT_BITS-1:0] slot);
    return RANK_BITS'(12 - $clog2(SLOT_DEPTH[slot]));
  endfunction

  // Weight of the one array set in a one-hot vector, zero for none
  function automatic weight_t onehot_weight(logic [ARRAYS-1:0] onehot);
    weight_t weight;
    weight = '0;
    for (int a = 0; a < ARRAYS; a++) begin
      if (onehot[a]) begin
        weight = weight | slot_weight(SLOT_BITS'(unsigned'(a)));
      end
    end
    return weight;
  endfunction

  // RANKS
  rank_t rank[ARRAYS];
  rank_t rank_next[ARRAYS];

  always_comb begin
    for (int a = 0; a < ARRAYS; a++) begin
      if (rst) begin
        rank_next[a] = slot_rank_reset(SLOT_BITS'(unsigned'(a)));
      end else if (rank_write && (a / RANKS_PER_WORD == int'(rank_write_index))) begin
        rank_next[a] = rank_write_data[RANK_BITS*(a%RANKS_PER_WORD)+:RANK_BITS];
      end else begin
        rank_next[a] = rank[a];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < ARRAYS; a++) begin
      rank[a] <= rank_next[a];
    end
  end

  // HOLDING AND RELEASES
  // An array holds its weight from its grant until its request drops. Its release then waits in
  // release_pending and is subtracted one array per clock, so the weight in use is late but never low.
  logic [ARRAYS-1:0] held;
  logic [ARRAYS-1:0] release_pending;
  logic [ARRAYS-1:0] release_pick;
  weight_t release_weight;
  logic [ARRAYS-1:0] grant_pulse;
  weight_t grant_weight;
  weight_t used;

  assign release_pick = release_pending & (~release_pending + 1'b1);

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= '0;
      release_pending <= '0;
      release_weight <= '0;
      used <= '0;
    end else begin
      held <= (held & request) | grant_pulse;
      release_pending <= (release_pending | (held & ~request)) & ~release_pick;
      release_weight <= onehot_weight(release_pick);
      used <= used + grant_weight - release_weight;
    end
  end

  // GRANT PIPELINE
  // Phase 0 checks which slot weights fit the budget left after the grant in flight, which is not
  // yet in used. Phase 1 picks the best-ranked waiting array among the fitting slots. The grant
  // leaves in the next phase 0 and enters used at its end, before the next phase 1 pick.
  logic phase;
  logic [SLOTS-1:0] slot_fits;
  logic [SUM_BITS-1:0] committed;
  logic [ARRAYS-1:0] candidate;
  logic pick_valid;
  logic [ARRAYS-1:0] pick_onehot;
  logic budget_evaluate;

  assign committed = SUM_BITS'(used) + SUM_BITS'(grant_weight);

  always_comb begin
    for (int a = 0; a < ARRAYS; a++) begin
      candidate[a] = request[a] && !held[a] && !release_pending[a] && slot_fits[SLOT_BITS'(unsigned'(a))];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      phase <= 1'b0;
      slot_fits <= '0;
      grant_pulse <= '0;
      grant_weight <= '0;
    end else begin
      phase <= !phase;
      if (!phase) begin
        for (int s = 0; s < SLOTS; s++) begin
          slot_fits[s] <=
              (committed + SUM_BITS'(slot_weight(SLOT_BITS'(unsigned'(s)))) <= SUM_BITS'(budget));
        end
        grant_pulse  <= '0;
        grant_weight <= '0;
      end else if (pick_valid && !budget_evaluate) begin
        grant_pulse  <= pick_onehot;
        grant_weight <= onehot_weight(pick_onehot);
      end
    end
  end

  assign grant = grant_pulse;

  // Minimum rank over the candidates, ties to the lower array index
  // Every pair of arrays is compared a clock ahead, from the ranks of the next clock, so the pick is
  // one AND over the other candidates per array. A tree of rank comparisons behind the fit check
  // did not fit one clock with 64 arrays.
  logic [ARRAYS-1:0] beats[ARRAYS];  // a is picked over b when both are candidates

  for (genvar a = 0; a < ARRAYS; a++) begin : g_beats
    assign beats[a][a] = 1'b1;

    for (genvar b = a + 1; b < ARRAYS; b++) begin : g_pair
      logic lower_first;

      always_ff @(posedge clk) begin
        lower_first <= rank_next[a] <= rank_next[b];
      end

      assign beats[a][b] = lower_first;
      assign beats[b][a] = !lower_first;
    end
  end

  for (genvar a = 0; a < ARRAYS; a++) begin : g_pick
    assign pick_onehot[a] = candidate[a] && ((beats[a] | ~candidate) == '1);
  end

  assign pick_valid = candidate != '0;

  // BUDGET WRITES
  // A write waits for a phase 1 clock with every release applied, so used is exact, and that clock
  // grants nothing, so the next pick already sees the new budget.
  logic budget_pending;
  weight_t budget_new;
  logic [SLOTS-1:0] slot_too_heavy;
  logic [SLOTS-1:0] slot_requested;
  logic budget_refused;

  always_comb begin
    slot_requested = '0;
    for (int a = 0; a < ARRAYS; a++) begin
      slot_requested[SLOT_BITS'(unsigned'(a))] = slot_requested[SLOT_BITS'(unsigned'(a))] | request[a];
    end
  end

  assign budget_evaluate = budget_pending && phase && (release_pending == '0) &&
      (release_weight == '0);
  assign budget_refused = ((slot_requested & slot_too_heavy) != '0) || (used > budget_new);

  always_ff @(posedge clk) begin
    if (rst) begin
      budget <= WEIGHT_BITS'(BUDGET_RESET);
      budget_pending <= 1'b0;
      budget_new <= '0;
      slot_too_heavy <= '0;
      budget_write_done <= 1'b0;
      budget_write_accepted <= 1'b0;
    end else begin
      budget_write_done <= 1'b0;
      if (budget_write) begin
        budget_pending <= 1'b1;
        budget_new <= budget_write_value;
        for (int s = 0; s < SLOTS; s++) begin
          slot_too_heavy[s] <= (slot_weight(SLOT_BITS'(unsigned'(s))) > budget_write_value);
        end
      end else if (budget_evaluate) begin
        budget_pending <= 1'b0;
        budget_write_done <= 1'b1;
        budget_write_accepted <= !budget_refused;
        if (!budget_refused) begin
          budget <= budget_new;
        end
      end
    end
  end

  // STATUS
  assign weight_used = used;
  assign granted = held;
  assign waiting = request & ~held;

endmodule
