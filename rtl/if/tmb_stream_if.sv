// Flit stream with valid/ready between units of one clock domain.
interface tmb_stream_if;
  import tmb_pkg::*;

  logic  valid;
  logic  ready;
  flit_t flit;

  modport source(output valid, output flit, input ready);
  modport sink(input valid, input flit, output ready);
  modport monitor(input valid, input flit, input ready);
endinterface
