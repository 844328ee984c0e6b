// snoop to a core
interface bd_snp_if;
  import bd_pkg::*;
  logic valid;
  logic ready;
  snoop_t snp;
  modport src(output valid, output snp, input ready);
  modport dst(input valid, input snp, output ready);
endinterface
