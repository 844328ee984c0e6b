// forward handler: snoops and recall state against the entry table
interface bd_fwd_recall_if;
  import bd_pkg::*;
  logic [NUM_FWD-1:0] snooping;
  line_addr_t addr[NUM_FWD];
  logic [NUM_BANKS-1:0] res_valid;
  bank_evt_t res[NUM_BANKS];
  logic take;
  fwd_idx_t take_idx;
  logic [NUM_FWD-1:0] answered;
  logic port_free;
  logic err_taken;
  logic [NUM_FWD-1:0] done;
  core_vec_t cores[NUM_FWD];
  logic [NUM_FWD-1:0] has_data;
  logic write;
  fwd_idx_t write_idx;
  line_t write_data;
  logic write_poison;
  logic err_valid;
  err_rec_t err_rec;
  modport recall(
      input snooping,
      input addr,
      input res_valid,
      input res,
      input take,
      input take_idx,
      input answered,
      input port_free,
      input err_taken,
      output done,
      output cores,
      output has_data,
      output write,
      output write_idx,
      output write_data,
      output write_poison,
      output err_valid,
      output err_rec
  );
  modport entries(
      output snooping,
      output addr,
      output res_valid,
      output res,
      output take,
      output take_idx,
      output answered,
      output port_free,
      output err_taken,
      input done,
      input cores,
      input has_data,
      input write,
      input write_idx,
      input write_data,
      input write_poison,
      input err_valid,
      input err_rec
  );
endinterface
