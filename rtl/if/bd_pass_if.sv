// a pass offered to a bank's P0
interface bd_pass_if;
  import bd_pkg::*;
  logic valid;
  logic ready;
  pass_t pass;
  modport src(output valid, output pass, input ready);
  modport dst(input valid, input pass, output ready);
endinterface
