// lines at the outbound REQ and DAT ports, whether an Unblock of each is still in the RAC,
// and the entry of an Unblock transferred on the RSP port
interface bd_line_hold_if;
  import bd_pkg::*;
  line_addr_t req_addr;
  line_addr_t dat_addr;
  logic req_hold;
  logic dat_hold;
  logic unblock_sent;
  rac_idx_t unblock_entry;
  modport port(
      output req_addr,
      output dat_addr,
      output unblock_sent,
      output unblock_entry,
      input req_hold,
      input dat_hold
  );
  modport rac(
      input req_addr,
      input dat_addr,
      input unblock_sent,
      input unblock_entry,
      output req_hold,
      output dat_hold
  );
endinterface
