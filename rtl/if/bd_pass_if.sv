// a pass offered to a bank's P0
interface bd_pass_if;
  import bd_pkg::*;
  logic valid;
  logic ready;
  pass_t pass;
  // the bank may hold a response slot for the pass on offer
  logic slot_held;
  modport src(output valid, output pass, input ready, input slot_held);
  modport dst(input valid, input pass, output ready, output slot_held);
endinterface
