// what a bank decided in P2, seen by every unit, and the same decision unregistered
interface bd_evt_if;
  import bd_pkg::*;
  logic valid;
  bank_evt_t evt;
  logic p2_valid;
  bank_evt_t p2_evt;
  modport bank(output valid, output evt, output p2_valid, output p2_evt);
  modport listen(input valid, input evt, input p2_valid, input p2_evt);
endinterface
