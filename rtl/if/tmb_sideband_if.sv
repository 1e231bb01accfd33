// Registered point-to-point wires between the root and one node.
interface tmb_sideband_if;
  import tmb_pkg::*;
  import tmb_build_pkg::*;

  // Root to node
  logic [WEIGHT_BITS-1:0] budget;
  logic [      SLOTS-1:0] grant;  // one cycle per granted array
  logic                   capture_strobe;

  // Node to root
  logic [      SLOTS-1:0] request;  // level, held from START acceptance until done or cleared
  logic                   scan_idle;

  modport root(output budget, output grant, output capture_strobe, input request, input scan_idle);
  modport node(input budget, input grant, input capture_strobe, output request, output scan_idle);
endinterface
