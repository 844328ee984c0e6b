// snoop response or grant acknowledgement without its data
interface bd_srsp_ctl_if;
  import bd_pkg::*;
  logic valid;
  logic ready;
  srsp_ctl_t srsp;
  modport src(output valid, output srsp, input ready);
  modport dst(input valid, input srsp, output ready);
endinterface
