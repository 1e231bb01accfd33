// Memory wrapper to the node's syndrome log: events out, injection settings in.
interface tmb_ecc_if;
  import tmb_pkg::*;

  // Wrapper to log
  logic        event_valid;  // registered, one per decoded read with a nonzero syndrome
  ecc_event_t  event_data;
  logic        inject_taken;  // a write took the injection in this clock

  // Log to wrapper
  ecc_inject_t inject;
  logic        events_enable;  // boot is done and the core is out of reset

  modport wrap(
      output event_valid,
      output event_data,
      output inject_taken,
      input inject,
      input events_enable
  );
  modport log(
      input event_valid,
      input event_data,
      input inject_taken,
      output inject,
      output events_enable
  );
endinterface
