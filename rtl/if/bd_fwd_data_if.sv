// forward data read out of a bank
interface bd_fwd_data_if;
  import bd_pkg::*;
  logic valid;
  fwd_idx_t fwd;
  line_t data;
  logic poison;
  logic dirty;
  modport bank(output valid, output fwd, output data, output poison, output dirty);
  modport fwd_h(input valid, input fwd, input data, input poison, input dirty);
endinterface
