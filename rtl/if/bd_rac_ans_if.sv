// answers from the home that passed the RAC's checks
interface bd_rac_ans_if;
  import bd_pkg::*;
  logic dat_take;
  rac_idx_t dat_r;
  logic [NUM_RAC-1:0] dat_hot;
  grant_e dat_grant;
  line_t dat_data;
  logic dat_poison;
  logic dat_fast;
  logic dat_port_valid;
  core_t dat_port_core;
  logic rsp_grant;
  logic rsp_nack;
  logic [NUM_RAC-1:0] rsp_hot;
  modport check(
      output dat_take,
      output dat_r,
      output dat_hot,
      output dat_grant,
      output dat_data,
      output dat_poison,
      output dat_fast,
      output dat_port_valid,
      output dat_port_core,
      output rsp_grant,
      output rsp_nack,
      output rsp_hot
  );
  modport user(
      input dat_take,
      input dat_r,
      input dat_hot,
      input dat_grant,
      input dat_data,
      input dat_poison,
      input dat_fast,
      input dat_port_valid,
      input dat_port_core,
      input rsp_grant,
      input rsp_nack,
      input rsp_hot
  );
endinterface
