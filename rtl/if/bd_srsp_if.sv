// snoop response or grant acknowledgement, assembled
interface bd_srsp_if;
  import bd_pkg::*;
  logic valid;
  logic ready;
  srsp_line_t srsp;
  modport src(output valid, output srsp, input ready);
  modport dst(input valid, input srsp, output ready);
  modport mon(input valid, input srsp, input ready);
endinterface
