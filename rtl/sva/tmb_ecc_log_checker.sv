// Log, holding register, count and injection properties of one node's syndrome log.
// Checkers read only the fields they check, so unused bits are waived for the whole module.
/* verilator lint_off UNUSEDSIGNAL */
module tmb_ecc_log_checker
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int COUNT_BITS = ECC_LOG_COUNT_BITS,
    parameter int INDEX_BITS = $clog2(ECC_LOG_DEPTH)
) (
    input logic clk,
    input logic rst,
    input logic events_enable,

    // COMMANDS
    input logic                             set,
    input logic                             clear,
    input logic                             read,
    input logic        [         SLOTS-1:0] slots,
    input ecc_inject_t                      set_inject,
    input logic                             log_functional,
    input logic        [ECC_COUNT_BITS-1:0] threshold,

    // EVENTS AND HOLDING REGISTERS
    input logic       [SLOTS-1:0] counted,
    input ecc_event_t [SLOTS-1:0] event_data,
    input logic       [SLOTS-1:0] offer,
    input logic       [SLOTS-1:0] accept,
    input logic       [SLOTS-1:0] drop,
    input logic       [SLOTS-1:0] hold_valid,
    input ecc_event_t [SLOTS-1:0] hold_event,
    input logic       [SLOTS-1:0] grant,
    input logic                   move,

    // LOG
    input logic       [           COUNT_BITS-1:0] log_count,
    input logic       [           INDEX_BITS-1:0] head,
    input logic       [           INDEX_BITS-1:0] tail,
    input logic       [ECC_EVENT_NUMBER_BITS-1:0] head_number,
    input logic       [ECC_EVENT_NUMBER_BITS-1:0] next_number,
    input ecc_entry_t [        ECC_LOG_DEPTH-1:0] log_entry,
    input logic       [           COUNT_BITS-1:0] removed,

    // COUNTS AND INJECTION
    input logic        [SLOTS-1:0][ECC_COUNT_BITS-1:0] corrected,
    input logic        [SLOTS-1:0][ECC_COUNT_BITS-1:0] uncorrectable,
    input logic        [SLOTS-1:0][ECC_COUNT_BITS-1:0] not_logged,
    input logic        [SLOTS-1:0]                     inject_taken,
    input ecc_inject_t [SLOTS-1:0]                     inject,

    // SNAPSHOT AND ALARM
    input logic                           snapshot_valid,
    input logic       [   COUNT_BITS-1:0] entries_left,
    input logic       [   COUNT_BITS-1:0] entries_returned,
    input ecc_entry_t [ECC_LOG_DEPTH-1:0] entries,
    input logic                           alarm,
    input logic                           uncorrectable_seen
);

  localparam logic [ECC_COUNT_BITS-1:0] COUNT_MAX = '1;
  localparam logic [COUNT_BITS-1:0] LOG_FULL = COUNT_BITS'(ECC_LOG_DEPTH);

  function automatic int words_with(input ecc_event_t event_value, input ecc_result_e result);
    int words;
    words = 0;
    for (int word = 0; word < MAX_CODE_WORDS; word++) begin
      if (event_value.code[word].result == result) words++;
    end
    return words;
  endfunction

  function automatic logic [ECC_COUNT_BITS-1:0] saturated(input int value);
    return (value > int'(COUNT_MAX)) ? COUNT_MAX : ECC_COUNT_BITS'(value);
  endfunction

  // COMMANDS
  assert property (@(posedge clk) disable iff (rst) $onehot0({set, clear, read}))
  else $error("ecc log: more than one command in a clock");

  // LOG BOUNDS AND POINTERS
  assert property (@(posedge clk) disable iff (rst) log_count <= LOG_FULL)
  else $error("ecc log: log above its depth");

  assert property (@(posedge clk) disable iff (rst) move |-> log_count < LOG_FULL)
  else $error("ecc log: entry written into a full log");

  assert property (@(posedge clk) disable iff (rst) removed <= log_count)
  else $error("ecc log: more entries removed than held");

  assert property (@(posedge clk) disable iff (rst) INDEX_BITS'(head + INDEX_BITS'(log_count)) == tail)
  else $error("ecc log: pointers and count out of step");

  // Count and next number formed one clock ahead from the moves, acknowledges and clears
  logic [COUNT_BITS-1:0] count_expected;
  logic [ECC_EVENT_NUMBER_BITS-1:0] number_expected;

  always_ff @(posedge clk) begin
    if (rst) begin
      count_expected  <= '0;
      number_expected <= '0;
    end else begin
      count_expected  <= clear ? COUNT_BITS'(move) : log_count - removed + COUNT_BITS'(move);
      number_expected <= next_number + ECC_EVENT_NUMBER_BITS'(move);
    end
  end

  assert property (@(posedge clk) disable iff (rst) log_count == count_expected)
  else $error("ecc log: entry lost or duplicated");

  // EVENT NUMBERS
  assert property (@(posedge clk) disable iff (rst) next_number == number_expected)
  else $error("ecc log: event number not counting logged entries");

  assert property (@(posedge clk) disable iff (rst)
      head_number + ECC_EVENT_NUMBER_BITS'(log_count) == next_number)
  else $error("ecc log: head number and next number out of step");

  assert property (@(posedge clk) disable iff (rst)
      log_count != '0 |-> log_entry[head].number == head_number)
  else $error("ecc log: head entry number differs");

  for (genvar index = 0; index + 1 < ECC_LOG_DEPTH; index++) begin : g_order
    assert property (@(posedge clk) disable iff (rst)
        COUNT_BITS'(index + 1) < log_count |->
        log_entry[INDEX_BITS'(head+INDEX_BITS'(index+1))].number ==
        log_entry[INDEX_BITS'(head+INDEX_BITS'(index))].number + 1'b1)
    else $error("ecc log: entries %0d and %0d not consecutive", index, index + 1);
  end

  // HOLDING REGISTERS
  // A shadow of each holding register with the order in which its events were accepted.
  int unsigned accepted_total[SLOTS];
  int unsigned shadow_order[SLOTS];
  int unsigned logged_order[SLOTS];
  logic [SLOTS-1:0] logged_any;
  logic [SLOTS-1:0] shadow_full;
  ecc_event_t [SLOTS-1:0] shadow_event;
  logic [SLOTS-1:0] moving;
  logic [SLOTS-1:0] cleared;
  ecc_event_t move_event;
  logic [SLOT_BITS-1:0] move_slot;
  ecc_entry_t move_entry;

  assign moving  = move ? grant : '0;
  assign cleared = clear ? slots : '0;

  always_comb begin
    move_event = '0;
    move_slot  = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (grant[slot]) begin
        move_event = shadow_event[slot];
        move_slot  = SLOT_BITS'(slot);
      end
    end
    move_entry = '{number: next_number, slot: move_slot, event_data: move_event};
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_full <= '0;
      logged_any  <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        accepted_total[slot] <= 0;
        shadow_order[slot]   <= 0;
        logged_order[slot]   <= 0;
      end
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (moving[slot]) begin
          logged_any[slot]   <= 1'b1;
          logged_order[slot] <= shadow_order[slot];
        end
        if (accept[slot]) begin
          shadow_full[slot] <= 1'b1;
          shadow_event[slot] <= event_data[slot];
          shadow_order[slot] <= accepted_total[slot];
          accepted_total[slot] <= accepted_total[slot] + 1;
        end else if (moving[slot] || cleared[slot]) begin
          shadow_full[slot] <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst) $onehot0(grant))
  else $error("ecc log: more than one holding register granted");

  assert property (@(posedge clk) disable iff (rst) (grant & ~hold_valid) == '0)
  else $error("ecc log: empty holding register granted");

  assert property (@(posedge clk) disable iff (rst) hold_valid != '0 && log_count < LOG_FULL &&
      (grant & cleared) == '0 |-> move)
  else $error("ecc log: holding register waits while the log has room");

  assert property (@(posedge clk) disable iff (rst) move |=> log_entry[$past(
      tail
  )] == $past(
      move_entry
  ))
  else $error("ecc log: logged entry differs from the accepted event");

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    if (SLOT_ECC[slot]) begin : g_ecc
      int corrected_words;
      int uncorrectable_words;

      assign corrected_words = words_with(event_data[slot], ECC_CORRECTED);
      assign uncorrectable_words = words_with(event_data[slot], ECC_UNCORRECTABLE);

      // Events and holding register
      assert property (@(posedge clk) disable iff (rst) !events_enable |-> !counted[slot])
      else $error("ecc log: slot %0d event taken before boot is done", slot);

      assert property (@(posedge clk) disable iff (rst) offer[slot] == (counted[slot] &&
          (event_data[slot].source == ECC_SOURCE_TEST || log_functional)))
      else $error("ecc log: slot %0d event logging does not follow the source and setting", slot);

      assert property (@(posedge clk) disable iff (rst)
          accept[slot] |-> !hold_valid[slot] || moving[slot] || cleared[slot])
      else $error("ecc log: slot %0d waiting event overwritten", slot);

      assert property (@(posedge clk) disable iff (rst) offer[slot] == (accept[slot] || drop[slot]) &&
          !(accept[slot] && drop[slot]))
      else $error("ecc log: slot %0d event neither held nor dropped", slot);

      assert property (@(posedge clk) disable iff (rst)
          drop[slot] |-> hold_valid[slot] && !moving[slot] && !cleared[slot])
      else $error("ecc log: slot %0d event dropped while its holding register was free", slot);

      assert property (@(posedge clk) disable iff (rst) hold_valid[slot] == shadow_full[slot])
      else $error("ecc log: slot %0d holding register lost or duplicated an event", slot);

      assert property (@(posedge clk) disable iff (rst)
          hold_valid[slot] |-> hold_event[slot] == shadow_event[slot])
      else $error("ecc log: slot %0d holding register content differs", slot);

      // Events of one array enter the log in the order they were accepted, each once
      assert property (@(posedge clk) disable iff (rst)
          moving[slot] && logged_any[slot] |-> shadow_order[slot] > logged_order[slot])
      else $error("ecc log: slot %0d event logged out of order or twice", slot);

      // Counts
      // Expected counts formed one clock ahead from the event and the clear of that clock
      logic [ECC_COUNT_BITS-1:0] corrected_expected;
      logic [ECC_COUNT_BITS-1:0] uncorrectable_expected;
      logic [ECC_COUNT_BITS-1:0] not_logged_expected;

      always_ff @(posedge clk) begin
        if (rst) begin
          corrected_expected <= '0;
          uncorrectable_expected <= '0;
          not_logged_expected <= '0;
        end else begin
          corrected_expected <= saturated(
              (cleared[slot] ? 0 : int'(corrected[slot])) + (counted[slot] ? corrected_words : 0)
          );
          uncorrectable_expected <= saturated(
              (cleared[slot] ? 0 : int'(uncorrectable[slot])) +
                                              (counted[slot] ? uncorrectable_words : 0)
          );
          not_logged_expected <= saturated(
              (cleared[slot] ? 0 : int'(not_logged[slot])) + int'(drop[slot])
          );
        end
      end

      assert property (@(posedge clk) disable iff (rst) corrected[slot] == corrected_expected)
      else $error("ecc log: slot %0d corrected count differs", slot);

      assert property (@(posedge clk) disable iff (rst)
          uncorrectable[slot] == uncorrectable_expected)
      else $error("ecc log: slot %0d uncorrectable count differs", slot);

      assert property (@(posedge clk) disable iff (rst) not_logged[slot] == not_logged_expected)
      else $error("ecc log: slot %0d not-logged count differs", slot);

      assert property (@(posedge clk) disable iff (rst) !cleared[slot] |=> corrected[slot] >= $past(
          corrected[slot]
      ) && uncorrectable[slot] >= $past(
          uncorrectable[slot]
      ) && not_logged[slot] >= $past(
          not_logged[slot]
      ))
      else $error("ecc log: slot %0d count decreased without a clear", slot);

      assert property (@(posedge clk) disable iff (rst) !cleared[slot] &&
          corrected[slot] == COUNT_MAX |=> corrected[slot] == COUNT_MAX)
      else $error("ecc log: slot %0d corrected count wrapped", slot);

      assert property (@(posedge clk) disable iff (rst) !cleared[slot] &&
          uncorrectable[slot] == COUNT_MAX |=> uncorrectable[slot] == COUNT_MAX)
      else $error("ecc log: slot %0d uncorrectable count wrapped", slot);

      assert property (@(posedge clk) disable iff (rst) !cleared[slot] &&
          not_logged[slot] == COUNT_MAX |=> not_logged[slot] == COUNT_MAX)
      else $error("ecc log: slot %0d not-logged count wrapped", slot);

      // Injection
      assert property (@(posedge clk) disable iff (rst)
          inject_taken[slot] && inject[slot].mode == INJECT_ONCE && !(set && slots[slot]) |=>
          inject[slot].mode == INJECT_OFF)
      else $error("ecc log: slot %0d next-write injection still armed after its write", slot);

      assert property (@(posedge clk) disable iff (rst)
          set && slots[slot] |=> inject[slot].mode == $past(
          set_inject.mode
      ) && inject[slot].column0 == $past(
          set_inject.column0
      ) && inject[slot].column1 == $past(
          set_inject.column1
      ))
      else $error("ecc log: slot %0d SET_ECC injection setting lost", slot);
    end
  end

  // SNAPSHOT
  assert property (@(posedge clk) disable iff (rst) snapshot_valid |-> $past(read) && !$past(rst))
  else $error("ecc log: snapshot without a read");

  assert property (@(posedge clk) disable iff (rst) read |=> snapshot_valid)
  else $error("ecc log: read without a snapshot");

  assert property (@(posedge clk) disable iff (rst)
      snapshot_valid |-> entries_returned <= entries_left && entries_left <= LOG_FULL)
  else $error("ecc log: snapshot returns more entries than it holds");

  // The returned entries are read from the log a clock after the read, so they must still hold what
  // the log held at the read's new head in the read's clock.
  ecc_entry_t [ECC_LOG_DEPTH-1:0] read_view;

  always_ff @(posedge clk) begin
    for (int index = 0; index < ECC_LOG_DEPTH; index++) begin
      read_view[index] <= log_entry[head+INDEX_BITS'(removed)+INDEX_BITS'(index)];
    end
  end

  for (genvar index = 0; index < ECC_LOG_DEPTH; index++) begin : g_snapshot_entry
    assert property (@(posedge clk) disable iff (rst) snapshot_valid |->
        entries[index] == ((COUNT_BITS'(index) < entries_returned) ? read_view[index] : '0))
    else $error("ecc log: snapshot entry %0d differs from the log at the read", index);
  end

  // ALARM
  logic alarm_expected;
  logic uncorrectable_expected;

  always_comb begin
    alarm_expected = 1'b0;
    uncorrectable_expected = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (uncorrectable[slot] != '0) begin
        uncorrectable_expected = 1'b1;
        alarm_expected = 1'b1;
      end
      if (threshold != '0 && corrected[slot] >= threshold) begin
        alarm_expected = 1'b1;
      end
    end
  end

  // The alarm registers follow the counts and the threshold by one clock
  assert property (@(posedge clk) disable iff (rst) ##1 alarm == $past(alarm_expected))
  else $error("ecc log: alarm differs from the counts and threshold");

  assert property (@(posedge clk) disable iff (rst) ##1 uncorrectable_seen == $past(
      uncorrectable_expected
  ))
  else $error("ecc log: uncorrectable summary differs from the counts");
endmodule

bind tmb_ecc_log tmb_ecc_log_checker ecc_log_checker (
    .clk               (clk),
    .rst               (rst),
    .events_enable     (events_enable),
    .set               (ctrl.set),
    .clear             (ctrl.clear),
    .read              (ctrl.read),
    .slots             (ctrl.slots),
    .set_inject        (ctrl.inject),
    .log_functional    (settings.log_functional),
    .threshold         (settings.threshold),
    .counted           (counted),
    .event_data        (event_data),
    .offer             (offer),
    .accept            (accept),
    .drop              (drop),
    .hold_valid        (hold_valid),
    .hold_event        (hold_event),
    .grant             (grant),
    .move              (move),
    .log_count         (log_count),
    .head              (head),
    .tail              (tail),
    .head_number       (head_number),
    .next_number       (next_number),
    .log_entry         (log_entry),
    .removed           (removed),
    .corrected         (corrected),
    .uncorrectable     (uncorrectable),
    .not_logged        (not_logged),
    .inject_taken      (inject_taken),
    .inject            (inject),
    .snapshot_valid    (ctrl.snapshot_valid),
    .entries_left      (ctrl.entries_left),
    .entries_returned  (ctrl.entries_returned),
    .entries           (ctrl.entries),
    .alarm             (ctrl.alarm),
    .uncorrectable_seen(ctrl.uncorrectable_seen)
);
/* verilator lint_on UNUSEDSIGNAL */
