// a tracker pass without its line
interface bd_pass_ctl_if;
  import bd_pkg::*;
  logic valid;
  logic ready;
  pass_ctl_t pass;
  modport src(output valid, output pass, input ready);
  modport dst(input valid, input pass, output ready);
endinterface
