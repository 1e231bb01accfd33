// One ring channel with credit flow control; each credit pulse frees one word of the receiver.
interface tmb_ring_if;
  import tmb_pkg::*;

  logic  valid;
  flit_t flit;
  logic  credit;

  modport tx(output valid, output flit, input credit);
  modport rx(input valid, input flit, output credit);
  modport monitor(input valid, input flit, input credit);
endinterface
