// forward served out of the write-back buffer
interface bd_wbb_read_if;
  import bd_pkg::*;
  logic req;
  wbb_idx_t idx;
  line_addr_t addr;
  logic rsp_valid;
  logic hit;
  line_t data;
  logic poison;
  modport fwd_h(
      output req,
      output idx,
      output addr,
      input rsp_valid,
      input hit,
      input data,
      input poison
  );
  modport wbb(
      input req,
      input idx,
      input addr,
      output rsp_valid,
      output hit,
      output data,
      output poison
  );
endinterface
