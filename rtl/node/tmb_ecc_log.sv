// Syndrome counts, event log and error injection settings of one node's ECC arrays.
module tmb_ecc_log
  import tmb_pkg::*;
  import tmb_build_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic events_enable, // boot is done

    tmb_ecc_if.log      ecc [SLOTS],
    tmb_ecc_ctrl_if.log ctrl
);

  localparam int INDEX_BITS = $clog2(ECC_LOG_DEPTH);
  localparam int COUNT_BITS = ECC_LOG_COUNT_BITS;
  localparam int WORD_COUNT_BITS = $clog2(MAX_CODE_WORDS + 1);
  localparam logic [ECC_COUNT_BITS-1:0] COUNT_MAX = '1;
  localparam logic [COUNT_BITS-1:0] LOG_FULL = COUNT_BITS'(ECC_LOG_DEPTH);

  function automatic logic [ECC_COUNT_BITS-1:0] saturating_add(
      input logic [ECC_COUNT_BITS-1:0] count, input logic [WORD_COUNT_BITS-1:0] amount);
    logic [ECC_COUNT_BITS:0] sum;
    sum = {1'b0, count} + (ECC_COUNT_BITS + 1)'(amount);
    return sum[ECC_COUNT_BITS] ? COUNT_MAX : sum[ECC_COUNT_BITS-1:0];
  endfunction

  // NODE SETTINGS
  ecc_settings_t settings;

  always_ff @(posedge clk) begin
    if (rst) begin
      settings <= '{threshold: '0, reserved: '0, log_functional: 1'b1};
    end else if (ctrl.set) begin
      settings <= '{
          threshold: ctrl.settings.threshold,
          reserved: '0,
          log_functional: ctrl.settings.log_functional
      };
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Reserved fields are checked at the decode
  logic command_unused;
  assign command_unused = ^{ctrl.settings, ctrl.inject, ctrl.read_request};
  // verilator lint_on UNUSEDSIGNAL

  // PER-ARRAY STATE
  // verilator lint_off UNUSEDSIGNAL
  // Bits of arrays without ECC are tied to zero and only the checker reads them
  logic [SLOTS-1:0] counted;  // event seen after boot
  logic [SLOTS-1:0] offer;  // event wants its holding register
  logic [SLOTS-1:0] accept;
  logic [SLOTS-1:0] drop;
  logic [SLOTS-1:0] cleared;
  logic [SLOTS-1:0] inject_taken;
  ecc_event_t [SLOTS-1:0] event_data;
  logic [SLOTS-1:0] moving;
  // verilator lint_on UNUSEDSIGNAL
  logic [SLOTS-1:0] hold_valid;
  ecc_event_t [SLOTS-1:0] hold_event;
  logic [SLOTS-1:0] grant;
  logic [SLOTS-1:0][ECC_COUNT_BITS-1:0] corrected;
  logic [SLOTS-1:0][ECC_COUNT_BITS-1:0] uncorrectable;
  logic [SLOTS-1:0][ECC_COUNT_BITS-1:0] not_logged;
  logic [SLOTS-1:0] first_valid;
  ecc_event_t [SLOTS-1:0] first_event;
  ecc_inject_t [SLOTS-1:0] inject;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    if (SLOT_ECC[slot]) begin : g_ecc
      logic [WORD_COUNT_BITS-1:0] corrected_words;
      logic [WORD_COUNT_BITS-1:0] uncorrectable_words;
      logic [ECC_COUNT_BITS-1:0] corrected_count;
      logic [ECC_COUNT_BITS-1:0] uncorrectable_count;
      logic [ECC_COUNT_BITS-1:0] not_logged_count;
      logic [ECC_COUNT_BITS-1:0] not_logged_next;
      logic [ECC_COUNT_BITS-1:0] corrected_next;
      logic [ECC_COUNT_BITS-1:0] uncorrectable_next;
      logic has_uncorrectable;
      logic hold_full;
      ecc_event_t hold_data;
      logic first_full;
      ecc_event_t first_data;
      ecc_inject_t setting;

      assign counted[slot] = ecc[slot].event_valid && events_enable;
      assign event_data[slot] = ecc[slot].event_data;
      assign inject_taken[slot] = ecc[slot].inject_taken;
      assign cleared[slot] = ctrl.clear && ctrl.slots[slot];

      // Code words by result
      always_comb begin
        corrected_words = '0;
        uncorrectable_words = '0;
        for (int word = 0; word < MAX_CODE_WORDS; word++) begin
          corrected_words += WORD_COUNT_BITS'(event_data[slot].code[word].result == ECC_CORRECTED);
          uncorrectable_words +=
              WORD_COUNT_BITS'(event_data[slot].code[word].result == ECC_UNCORRECTABLE);
        end
      end

      assign has_uncorrectable = counted[slot] && uncorrectable_words != '0;

      // Holding register
      // An event in the clock of a clear goes into the register that the clear empties.
      assign offer[slot] = counted[slot] &&
          (event_data[slot].source == ECC_SOURCE_TEST || settings.log_functional);
      assign accept[slot] = offer[slot] && (!hold_full || moving[slot] || cleared[slot]);
      assign drop[slot] = offer[slot] && !accept[slot];

      always_ff @(posedge clk) begin
        if (rst) begin
          hold_full <= 1'b0;
        end else if (accept[slot]) begin
          hold_full <= 1'b1;
        end else if (moving[slot] || cleared[slot]) begin
          hold_full <= 1'b0;
        end
      end

      always_ff @(posedge clk) begin
        if (accept[slot]) begin
          hold_data <= event_data[slot];
        end
      end

      assign hold_valid[slot] = hold_full;
      assign hold_event[slot] = hold_data;

      // Counts
      // The sums are formed from the registers alone and the clear selects last, because the
      // decode's command pulses arrive late in their clock.
      logic [ECC_COUNT_BITS-1:0] corrected_sum;
      logic [ECC_COUNT_BITS-1:0] uncorrectable_sum;
      logic [ECC_COUNT_BITS-1:0] not_logged_sum;

      assign corrected_sum = saturating_add(corrected_count, corrected_words);
      assign uncorrectable_sum = saturating_add(uncorrectable_count, uncorrectable_words);
      assign not_logged_sum = saturating_add(not_logged_count, WORD_COUNT_BITS'(1));

      always_comb begin
        if (cleared[slot]) begin
          corrected_next = counted[slot] ? ECC_COUNT_BITS'(corrected_words) : '0;
          uncorrectable_next = counted[slot] ? ECC_COUNT_BITS'(uncorrectable_words) : '0;
          not_logged_next = drop[slot] ? ECC_COUNT_BITS'(1) : '0;
        end else begin
          corrected_next = counted[slot] ? corrected_sum : corrected_count;
          uncorrectable_next = counted[slot] ? uncorrectable_sum : uncorrectable_count;
          not_logged_next = drop[slot] ? not_logged_sum : not_logged_count;
        end
      end

      always_ff @(posedge clk) begin
        if (rst) begin
          corrected_count <= '0;
          uncorrectable_count <= '0;
          not_logged_count <= '0;
        end else begin
          corrected_count <= corrected_next;
          uncorrectable_count <= uncorrectable_next;
          not_logged_count <= not_logged_next;
        end
      end

      assign corrected[slot] = corrected_count;
      assign uncorrectable[slot] = uncorrectable_count;
      assign not_logged[slot] = not_logged_count;

      // First uncorrectable event
      always_ff @(posedge clk) begin
        if (rst) begin
          first_full <= 1'b0;
          first_data <= '0;
        end else if (cleared[slot]) begin
          first_full <= has_uncorrectable;
          first_data <= has_uncorrectable ? event_data[slot] : '0;
        end else if (has_uncorrectable && !first_full) begin
          first_full <= 1'b1;
          first_data <= event_data[slot];
        end
      end

      assign first_valid[slot] = first_full;
      assign first_event[slot] = first_data;

      // Injection
      // A SET_ECC in the clock of a write that takes a next-write setting stands.
      always_ff @(posedge clk) begin
        if (rst) begin
          setting <= '0;
        end else if (ctrl.set && ctrl.slots[slot]) begin
          setting <= '{
              reserved_high: '0,
              test: ctrl.inject.test,
              functional: ctrl.inject.functional,
              mode: ctrl.inject.mode,
              reserved_mid: 1'b0,
              valid1: ctrl.inject.valid1,
              column1: ctrl.inject.column1,
              reserved_low: '0,
              valid0: ctrl.inject.valid0,
              column0: ctrl.inject.column0
          };
        end else if (cleared[slot]) begin
          setting <= '0;
        end else if (inject_taken[slot] && setting.mode == INJECT_ONCE) begin
          setting.mode <= INJECT_OFF;
        end
      end

      assign inject[slot] = setting;

      // Injection is off from the first clock of a core reset, before the setting register clears
      assign ecc[slot].inject = rst ? '0 : setting;
      assign ecc[slot].events_enable = events_enable;
    end else begin : g_plain
      // verilator lint_off UNUSEDSIGNAL
      logic plain_unused;
      assign plain_unused = ^{ecc[slot].event_valid, ecc[slot].event_data, ecc[slot].inject_taken,
          ctrl.slots[slot]};
      // verilator lint_on UNUSEDSIGNAL

      assign counted[slot] = 1'b0;
      assign offer[slot] = 1'b0;
      assign accept[slot] = 1'b0;
      assign drop[slot] = 1'b0;
      assign cleared[slot] = 1'b0;
      assign inject_taken[slot] = 1'b0;
      assign event_data[slot] = '0;
      assign hold_valid[slot] = 1'b0;
      assign hold_event[slot] = '0;
      assign corrected[slot] = '0;
      assign uncorrectable[slot] = '0;
      assign not_logged[slot] = '0;
      assign first_valid[slot] = 1'b0;
      assign first_event[slot] = '0;
      assign inject[slot] = '0;
      assign ecc[slot].inject = '0;
      assign ecc[slot].events_enable = 1'b0;
    end
  end

  // ROUND ROBIN
  logic [SLOTS-1:0] priority_mask;  // slots after the last one moved
  logic [SLOTS-1:0] after_last;
  logic [SLOTS-1:0] request;
  logic [COUNT_BITS-1:0] log_count;
  logic write;
  logic move;

  assign after_last = hold_valid & priority_mask;
  assign request = (after_last != '0) ? after_last : hold_valid;
  assign grant = request & (~request + 1'b1);

  // A holding register emptied by a clear does not move, so it takes no event number. Its entry
  // is still written past the tail, which keeps the clear off the write enables of the log.
  assign write = hold_valid != '0 && log_count != LOG_FULL;
  assign move = write && (grant & cleared) == '0;
  assign moving = move ? grant : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      priority_mask <= '1;
    end else if (move) begin
      priority_mask <= ~(grant | (grant - 1'b1));
    end
  end

  ecc_event_t move_event;
  logic [SLOT_BITS-1:0] move_slot;

  always_comb begin
    move_event = '0;
    move_slot  = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (grant[slot]) begin
        move_event |= hold_event[slot];
        move_slot |= SLOT_BITS'(slot);
      end
    end
  end

  // EVENT LOG
  // The log always holds the numbers head_number to next_number - 1, so an acknowledge finds its
  // entry by subtraction.
  ecc_entry_t [ECC_LOG_DEPTH-1:0] log_entry;
  logic [INDEX_BITS-1:0] head;
  logic [INDEX_BITS-1:0] tail;
  logic [ECC_EVENT_NUMBER_BITS-1:0] head_number;
  logic [ECC_EVENT_NUMBER_BITS-1:0] next_number;
  logic [ECC_EVENT_NUMBER_BITS-1:0] acknowledge_offset;
  logic acknowledge_match;
  logic acknowledge_hit;
  logic [COUNT_BITS-1:0] acknowledge_removed;
  logic [COUNT_BITS-1:0] removed;
  logic [INDEX_BITS-1:0] read_head;
  logic [COUNT_BITS-1:0] entries_left;

  always_ff @(posedge clk) begin
    if (write) begin
      log_entry[tail] <= '{number: next_number, slot: move_slot, event_data: move_event};
    end
  end

  // The acknowledge is worked out from the payload and the log alone, and the read pulse from the
  // decode only selects it at the end.
  assign acknowledge_offset = ctrl.read_request.acknowledge - head_number;
  assign acknowledge_match = ctrl.read_request.acknowledge_valid &&
      acknowledge_offset < ECC_EVENT_NUMBER_BITS'(log_count);
  assign acknowledge_removed = acknowledge_match ? COUNT_BITS'(acknowledge_offset) + 1'b1 : '0;
  assign acknowledge_hit = ctrl.read && acknowledge_match;
  assign removed = acknowledge_hit ? acknowledge_removed : '0;
  assign read_head = head + INDEX_BITS'(acknowledge_removed);
  assign entries_left = log_count - acknowledge_removed;

  always_ff @(posedge clk) begin
    if (rst) begin
      head <= '0;
      tail <= '0;
      log_count <= '0;
      head_number <= '0;
      next_number <= '0;
    end else begin
      if (move) begin
        tail <= tail + 1'b1;
        next_number <= next_number + 1'b1;
      end

      if (ctrl.clear) begin
        head <= tail;
        log_count <= COUNT_BITS'(move);
        head_number <= next_number;
      end else begin
        head <= acknowledge_hit ? read_head : head;
        log_count <= (acknowledge_hit ? entries_left : log_count) + COUNT_BITS'(move);
        if (acknowledge_hit) begin
          head_number <= ctrl.read_request.acknowledge + 1'b1;
        end
      end
    end
  end

  // READ SNAPSHOT
  // Taken from the registers of the read's clock, so an entry moving in that clock is left out. The
  // snapshot loads in every clock and only its valid bit follows the read, because the read pulse
  // comes late from the decode. The readout takes the snapshot in the clock after the read alone.
  // The entries are not copied. They are read from the log in that clock through the snapshot's head,
  // since no returned entry can be written in the two clocks (a write lands beyond the entries left).
  logic [COUNT_BITS-1:0] entries_most;
  logic [COUNT_BITS-1:0] entries_returned;
  logic [INDEX_BITS-1:0] snapshot_head;

  assign entries_most = (ctrl.read_request.max_entries == '0 ||
      COUNT_BITS'(ctrl.read_request.max_entries) > LOG_FULL) ? LOG_FULL :
      COUNT_BITS'(ctrl.read_request.max_entries);
  assign entries_returned = (entries_left < entries_most) ? entries_left : entries_most;

  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl.snapshot_valid <= 1'b0;
    end else begin
      ctrl.snapshot_valid <= ctrl.read;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl.snapshot_settings <= '0;
      ctrl.corrected <= '0;
      ctrl.uncorrectable <= '0;
      ctrl.not_logged <= '0;
      ctrl.next_number <= '0;
      ctrl.snapshot_inject <= '0;
      ctrl.first_valid <= 1'b0;
      ctrl.first_event <= '0;
      ctrl.entries_left <= '0;
      ctrl.entries_returned <= '0;
      snapshot_head <= '0;
    end else begin
      ctrl.snapshot_settings <= settings;
      ctrl.corrected <= corrected[ctrl.read_slot];
      ctrl.uncorrectable <= uncorrectable[ctrl.read_slot];
      ctrl.not_logged <= not_logged[ctrl.read_slot];
      ctrl.next_number <= next_number;
      ctrl.snapshot_inject <= inject[ctrl.read_slot];
      ctrl.first_valid <= first_valid[ctrl.read_slot];
      ctrl.first_event <= first_event[ctrl.read_slot];
      ctrl.entries_left <= entries_left;
      ctrl.entries_returned <= entries_returned;
      snapshot_head <= read_head;
    end
  end

  for (genvar index = 0; index < ECC_LOG_DEPTH; index++) begin : g_snapshot_entry
    assign ctrl.entries[index] = (COUNT_BITS'(index) < ctrl.entries_returned) ?
        log_entry[snapshot_head+INDEX_BITS'(index)] : '0;
  end

  // ALARM
  // Formed from the count and threshold registers, a clock behind them, because the decode's
  // command pulses already reach the counts late in their clock.
  logic [SLOTS-1:0] uncorrectable_any;
  logic [SLOTS-1:0] threshold_reached;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_alarm
    assign uncorrectable_any[slot] = uncorrectable[slot] != '0;
    assign threshold_reached[slot] = settings.threshold != '0 &&
        corrected[slot] >= settings.threshold;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl.alarm <= 1'b0;
      ctrl.uncorrectable_seen <= 1'b0;
    end else begin
      ctrl.alarm <= uncorrectable_any != '0 || threshold_reached != '0;
      ctrl.uncorrectable_seen <= uncorrectable_any != '0;
    end
  end

endmodule
