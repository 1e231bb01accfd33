// Repair chain controls and serial data passed from the root to node 0 and from node to node.
interface tmb_chain_if;
  logic shift;
  logic update;
  logic capture;
  logic data;

  modport driver(output shift, output update, output capture, output data);
  modport segment(input shift, input update, input capture, input data);
endinterface
