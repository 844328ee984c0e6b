// forward handler: answer messages against the entry table and line store
interface bd_fwd_answer_if;
  import bd_pkg::*;
  localparam int STORE_W = LINE_W + 1;
  logic [NUM_FWD-1:0] sending;
  logic [NUM_FWD-1:0] need_data;
  logic [NUM_FWD-1:0] need_shwb;
  logic [NUM_FWD-1:0] need_rsp;
  logic [NUM_FWD-1:0] dirty;
  msg_type_e fwd_type[NUM_FWD];
  msg_type_e rsp_type[NUM_FWD];
  line_addr_t addr[NUM_FWD];
  req_tag_t rtag[NUM_FWD];
  logic [SEQ_W-1:0] seq[NUM_FWD];
  logic offer_load;
  logic [STORE_W-1:0] store_rdata;
  logic load;
  fwd_idx_t load_idx;
  logic dat_fire;
  fwd_idx_t dat_idx;
  logic rsp_fire;
  fwd_idx_t rsp_idx;
  modport answer(
      input sending,
      input need_data,
      input need_shwb,
      input need_rsp,
      input dirty,
      input fwd_type,
      input rsp_type,
      input addr,
      input rtag,
      input seq,
      input offer_load,
      input store_rdata,
      output load,
      output load_idx,
      output dat_fire,
      output dat_idx,
      output rsp_fire,
      output rsp_idx
  );
  modport entries(
      output sending,
      output need_data,
      output need_shwb,
      output need_rsp,
      output dirty,
      output fwd_type,
      output rsp_type,
      output addr,
      output rtag,
      output seq,
      output offer_load,
      output store_rdata,
      input load,
      input load_idx,
      input dat_fire,
      input dat_idx,
      input rsp_fire,
      input rsp_idx
  );
endinterface
