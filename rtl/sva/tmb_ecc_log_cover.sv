// Cover points of tmb_ecc_log: event kinds, drops, a full log, acknowledges and collisions.
// Cover points read only the fields they need, so unused bits are waived for the whole module.
/* verilator lint_off UNUSEDSIGNAL */
module tmb_ecc_log_cover
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int COUNT_BITS = ECC_LOG_COUNT_BITS
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         set,
    input logic                         clear,
    input logic                         read,
    input logic        [     SLOTS-1:0] slots,
    input ecc_read_t                    read_request,
    input logic        [     SLOTS-1:0] counted,
    input ecc_event_t  [     SLOTS-1:0] event_data,
    input logic        [     SLOTS-1:0] drop,
    input logic        [     SLOTS-1:0] inject_taken,
    input ecc_inject_t [     SLOTS-1:0] inject,
    input logic                         move,
    input logic        [COUNT_BITS-1:0] log_count,
    input logic        [COUNT_BITS-1:0] removed
);

  localparam logic [COUNT_BITS-1:0] LOG_FULL = COUNT_BITS'(ECC_LOG_DEPTH);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    if (SLOT_ECC[slot]) begin : g_ecc
      logic [MAX_CODE_WORDS-1:0] corrected_word;
      logic [MAX_CODE_WORDS-1:0] uncorrectable_word;

      for (genvar word = 0; word < MAX_CODE_WORDS; word++) begin : g_word
        assign corrected_word[word] = event_data[slot].code[word].result == ECC_CORRECTED;
        assign uncorrectable_word[word] = event_data[slot].code[word].result == ECC_UNCORRECTABLE;
      end

      // EVENT KINDS
      cp_corrected :
      cover property (@(posedge clk) disable iff (rst)
          counted[slot] && corrected_word != '0 && uncorrectable_word == '0);

      cp_uncorrectable :
      cover property (@(posedge clk) disable iff (rst) counted[slot] && uncorrectable_word != '0);

      cp_functional :
      cover property (@(posedge clk) disable iff (rst)
          counted[slot] && event_data[slot].source == ECC_SOURCE_FUNCTIONAL);

      cp_test :
      cover property (@(posedge clk) disable iff (rst)
          counted[slot] && event_data[slot].source == ECC_SOURCE_TEST);

      // Both code words of a 144-bit array report in one event
      if (SLOT_WIDTH[slot] > ECC_CODE_BITS) begin : g_two_words
        cp_both_words :
        cover property (@(posedge clk) disable iff (rst)
            counted[slot] && (corrected_word | uncorrectable_word) == '1);
      end

      // FULL HOLDING REGISTER AND COLLISIONS
      cp_dropped :
      cover property (@(posedge clk) disable iff (rst) drop[slot]);

      cp_clear_with_event :
      cover property (@(posedge clk) disable iff (rst) clear && slots[slot] && counted[slot]);

      // SET_ECC in the clock of the write that takes a next-write setting
      cp_set_takes_once :
      cover property (@(posedge clk) disable iff (rst)
          set && slots[slot] && inject_taken[slot] && inject[slot].mode == INJECT_ONCE);
    end
  end

  // LOG
  cp_log_full :
  cover property (@(posedge clk) disable iff (rst) log_count == LOG_FULL);

  cp_acknowledge_removes :
  cover property (@(posedge clk) disable iff (rst) read && removed != '0);

  // A valid acknowledge of a number that is not in the log
  cp_acknowledge_removes_none :
  cover property (@(posedge clk) disable iff (rst)
      read && read_request.acknowledge_valid && log_count != '0 && removed == '0);

  cp_read_with_move :
  cover property (@(posedge clk) disable iff (rst) read && move);

endmodule

bind tmb_ecc_log tmb_ecc_log_cover cover_points (
    .clk         (clk),
    .rst         (rst),
    .set         (ctrl.set),
    .clear       (ctrl.clear),
    .read        (ctrl.read),
    .slots       (ctrl.slots),
    .read_request(ctrl.read_request),
    .counted     (counted),
    .event_data  (event_data),
    .drop        (drop),
    .inject_taken(inject_taken),
    .inject      (inject),
    .move        (move),
    .log_count   (log_count),
    .removed     (removed)
);
/* verilator lint_on UNUSEDSIGNAL */
