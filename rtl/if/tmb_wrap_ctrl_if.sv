// Node controller to one memory wrapper: repair register access.
interface tmb_wrap_ctrl_if;
  import tmb_pkg::*;

  logic    repair_write;  // one cycle, array idle
  repair_t repair_value;
  repair_t repair_active;

  modport ctrl(output repair_write, output repair_value, input repair_active);
  modport wrap(input repair_write, input repair_value, output repair_active);
endinterface
