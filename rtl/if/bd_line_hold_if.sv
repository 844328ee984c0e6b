// lines at the outbound REQ and DAT ports, and whether an Unblock of each is still in the RAC
interface bd_line_hold_if;
  import bd_pkg::*;
  line_addr_t req_addr;
  line_addr_t dat_addr;
  logic req_hold;
  logic dat_hold;
  modport port(output req_addr, output dat_addr, input req_hold, input dat_hold);
  modport rac(input req_addr, input dat_addr, output req_hold, output dat_hold);
endinterface
