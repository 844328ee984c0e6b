// settings from the register block
interface bd_cfg_if;
  import bd_pkg::*;
  cluster_t cluster_id;
  epoch_t epoch;
  logic [7:0] backoff_base;
  logic [ATTEMPT_W-1:0] esc_threshold;
  logic ecc_inject_valid;
  logic [1:0] ecc_inject_bits;
  modport regs(
      output cluster_id,
      output epoch,
      output backoff_base,
      output esc_threshold,
      output ecc_inject_valid,
      output ecc_inject_bits
  );
  modport user(
      input cluster_id,
      input epoch,
      input backoff_base,
      input esc_threshold,
      input ecc_inject_valid,
      input ecc_inject_bits
  );
endinterface
