// what a bank decided in P2, seen by every unit
interface bd_evt_if;
  import bd_pkg::*;
  logic valid;
  bank_evt_t evt;
  modport bank(output valid, output evt);
  modport listen(input valid, input evt);
endinterface
