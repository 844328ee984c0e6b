// forward served out of the write-back buffer
interface bd_wbb_read_if;
  import bd_pkg::*;
  logic req;
  wbb_idx_t idx;
  logic rsp_valid;
  line_t data;
  logic poison;
  modport fwd_h(output req, output idx, input rsp_valid, input data, input poison);
  modport wbb(input req, input idx, output rsp_valid, output data, output poison);
endinterface
