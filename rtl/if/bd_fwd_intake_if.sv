// forward handler: intake and sequence window against the entry table
interface bd_fwd_intake_if;
  import bd_pkg::*;
  logic [NUM_FWD-1:0] idle;
  logic [NUM_FWD-1:0] answered;
  logic [SEQ_W-1:0] answer_seq[NUM_FWD];
  logic take;
  fwd_idx_t take_idx;
  logic err_valid;
  err_rec_t err_rec;
  modport intake(
      input idle,
      input answered,
      input answer_seq,
      output take,
      output take_idx,
      output err_valid,
      output err_rec
  );
  modport entries(
      output idle,
      output answered,
      output answer_seq,
      input take,
      input take_idx,
      input err_valid,
      input err_rec
  );
endinterface
