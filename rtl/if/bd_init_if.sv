// directory sweep after a cache reset, then the ports open in two steps
interface bd_init_if;
  import bd_pkg::*;
  logic sweep_valid;
  set_t sweep_set;
  logic fabric_open;
  logic ports_open;
  modport ctl(output sweep_valid, output sweep_set, output fabric_open, output ports_open);
  modport user(input sweep_valid, input sweep_set, input fabric_open, input ports_open);
endinterface
