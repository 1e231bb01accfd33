// Word stream with valid/ready, used for the test ports and the TCK crossing.
interface tmb_word_if;
  import tmb_pkg::*;

  logic  valid;
  logic  ready;
  word_t data;

  modport source(output valid, output data, input ready);
  modport sink(input valid, input data, output ready);
  modport monitor(input valid, input data, input ready);
endinterface
