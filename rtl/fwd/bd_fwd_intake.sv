module bd_fwd_intake
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bd_fab_rx_if.dst fwd_in,
    bd_fwd_intake_if.intake ent
);

  fwd_idx_t free_idx;
  logic in_take;
  logic in_bad;
  syndrome_e seq_syn;
  logic err_in_q;
  err_rec_t err_in_rec_q;

  // lowest free entry
  always_comb begin
    free_idx = '0;
    for (int f = NUM_FWD - 1; f >= 0; f--) begin
      if (ent.idle[f]) free_idx = FWD_W'(f);
    end
  end

  assign fwd_in.ready = (ent.idle != '0) && !err_in_q;
  assign in_take = fwd_in.valid && fwd_in.ready && (seq_syn == SYN_NONE);
  assign in_bad = fwd_in.valid && fwd_in.ready && (seq_syn != SYN_NONE);

  assign ent.take = in_take;
  assign ent.take_idx = free_idx;

  bd_fwd_window u_window (
      .clk(clk),
      .rst_n(rst_n),
      .check_seq(fwd_in.hdr.seq),
      .check_syn(seq_syn),
      .accept(in_take),
      .answer_valid(ent.answered),
      .answer_seq(ent.answer_seq)
  );

  // a rejected forward is reported for one cycle, with the intake closed meanwhile
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_in_q <= 1'b0;
      err_in_rec_q <= '0;
    end else begin
      err_in_q <= in_bad;
      if (in_bad) begin
        err_in_rec_q.syndrome <= seq_syn;
        err_in_rec_q.source <= ERR_SRC_FWD;
        err_in_rec_q.msg_type <= fwd_in.hdr.msg_type;
        err_in_rec_q.src_node <= fwd_in.hdr.src;
        err_in_rec_q.core <= '0;
        err_in_rec_q.addr <= fwd_in.hdr.addr;
      end
    end
  end

  assign ent.err_valid = err_in_q;
  assign ent.err_rec   = err_in_rec_q;

endmodule
