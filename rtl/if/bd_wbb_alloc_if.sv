// write-back buffer entry for a dirty victim
interface bd_wbb_alloc_if;
  import bd_pkg::*;
  logic req;
  logic gnt;
  wbb_idx_t idx;
  logic wr_valid;
  wbb_idx_t wr_idx;
  line_addr_t wr_addr;
  line_t wr_data;
  logic wr_poison;
  modport bank(
      output req,
      input gnt,
      input idx,
      output wr_valid,
      output wr_idx,
      output wr_addr,
      output wr_data,
      output wr_poison
  );
  modport wbb(
      input req,
      output gnt,
      output idx,
      input wr_valid,
      input wr_idx,
      input wr_addr,
      input wr_data,
      input wr_poison
  );
endinterface
