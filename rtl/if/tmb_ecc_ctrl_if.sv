// Node controller to the node's syndrome log: commands in the decode clock, snapshot and alarm out.
interface tmb_ecc_ctrl_if;
  import tmb_pkg::*;
  import tmb_build_pkg::*;

  // Commands, one-clock pulses in the clock in which the node controller decodes them
  logic                                      set;  // SET_ECC, accepted
  logic                                      clear;  // CLEAR_ECC, accepted
  logic          [                SLOTS-1:0] slots;  // masked arrays of SET_ECC or CLEAR_ECC
  ecc_settings_t                             settings;  // SET_ECC word 0
  ecc_inject_t                               inject;  // SET_ECC word 1
  logic                                      read;  // READ_ECC, accepted
  logic          [            SLOT_BITS-1:0] read_slot;
  ecc_read_t                                 read_request;  // acknowledge and most entries

  // READ_ECC snapshot, valid in the clock after the read pulse and taken as of the read's clock,
  // with the acknowledge applied
  logic                                      snapshot_valid;
  ecc_settings_t                             snapshot_settings;
  logic          [       ECC_COUNT_BITS-1:0] corrected;
  logic          [       ECC_COUNT_BITS-1:0] uncorrectable;
  logic          [       ECC_COUNT_BITS-1:0] not_logged;
  logic          [ECC_EVENT_NUMBER_BITS-1:0] next_number;
  ecc_inject_t                               snapshot_inject;
  logic                                      first_valid;
  ecc_event_t                                first_event;
  logic          [   ECC_LOG_COUNT_BITS-1:0] entries_left;  // after the acknowledge
  logic          [   ECC_LOG_COUNT_BITS-1:0] entries_returned;  // at most the request's maximum
  ecc_entry_t    [        ECC_LOG_DEPTH-1:0] entries;  // from the new head

  // Node summary, registered
  logic                                      alarm;
  logic                                      uncorrectable_seen;

  modport ctrl(
      output set,
      output clear,
      output slots,
      output settings,
      output inject,
      output read,
      output read_slot,
      output read_request,
      input snapshot_valid,
      input snapshot_settings,
      input corrected,
      input uncorrectable,
      input not_logged,
      input next_number,
      input snapshot_inject,
      input first_valid,
      input first_event,
      input entries_left,
      input entries_returned,
      input entries,
      input alarm,
      input uncorrectable_seen
  );
  modport log(
      input set,
      input clear,
      input slots,
      input settings,
      input inject,
      input read,
      input read_slot,
      input read_request,
      output snapshot_valid,
      output snapshot_settings,
      output corrected,
      output uncorrectable,
      output not_logged,
      output next_number,
      output snapshot_inject,
      output first_valid,
      output first_event,
      output entries_left,
      output entries_returned,
      output entries,
      output alarm,
      output uncorrectable_seen
  );
endinterface
