// Repair chain controls from the root and the serial data of one segment.
interface tmb_chain_if;
  logic shift;
  logic update;
  logic capture;
  logic data;

  modport driver(output shift, output update, output capture, output data);
  modport segment(input shift, input update, input capture, input data);
endinterface
