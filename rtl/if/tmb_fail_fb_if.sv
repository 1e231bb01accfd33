// Fail capture back to one march sequencer: FIFO slots and stop requests.
interface tmb_fail_fb_if;
  import tmb_pkg::*;

  logic [1:0] reserve;  // slots reserved by reads issued this cycle (diagnosis mode)
  logic [RECORD_COUNT_BITS-1:0] free_slots;  // registered, already net of every reserve seen
  logic halt;  // one cycle, stop issue and drain
  stop_cause_e halt_cause;

  modport seq(output reserve, input free_slots, input halt, input halt_cause);
  modport capture(input reserve, output free_slots, output halt, output halt_cause);
endinterface
