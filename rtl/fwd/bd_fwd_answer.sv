module bd_fwd_answer
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bd_cfg_if.user cfg,
    bd_fwd_answer_if.answer ent,
    bd_fab_tx_if.src rsp_out,
    bd_fab_tx_if.src dat_out
);

  // DAT messages from a register loaded out of the line store
  logic [NUM_FWD-1:0] dat_vec;
  logic [FWD_W-1:0] dat_pick;
  logic dat_any;
  logic dat_load;
  logic dq_valid_q;
  logic dq_fill_q;
  fwd_idx_t dq_f_q;
  line_t dq_data_q;
  logic dq_poison_q;
  logic dat_fire;

  always_comb begin
    for (int f = 0; f < NUM_FWD; f++)
    dat_vec[f] = ent.sending[f] && (ent.need_data[f] || ent.need_shwb[f]);
  end

  bd_rr_arb #(
      .N(NUM_FWD)
  ) u_dat_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(dat_vec),
      .advance(dat_load),
      // verilator lint_off PINCONNECTEMPTY
      // the index is enough, the one-hot grant is not used
      .gnt(),
      // verilator lint_on PINCONNECTEMPTY
      .gnt_idx(dat_pick),
      .gnt_valid(dat_any)
  );

  // the offer slot reads first, the answer register when the port is left
  assign dat_load = dat_any && !dq_valid_q && !ent.offer_load;
  assign ent.load = dat_load;
  assign ent.load_idx = FWD_W'(dat_pick);

  always_comb begin
    dat_out.hdr = '0;
    dat_out.hdr.src = node_t'(cfg.cluster_id);
    dat_out.hdr.addr = ent.addr[dq_f_q];
    dat_out.hdr.tag = ent.rtag[dq_f_q];
    dat_out.hdr.seq = ent.seq[dq_f_q];
    if (ent.need_data[dq_f_q]) begin
      dat_out.hdr.msg_type = MSG_DATA;
      dat_out.hdr.dst = node_t'(ent.rtag[dq_f_q].cluster);
      if (ent.fwd_type[dq_f_q] == MSG_FWDGETS) dat_out.hdr.grant = GRANT_S;
      else dat_out.hdr.grant = ent.dirty[dq_f_q] ? GRANT_M : GRANT_E;
    end else begin
      dat_out.hdr.msg_type = MSG_SHWB;
      dat_out.hdr.dst = HOME_NODE;
      dat_out.hdr.dirty = 1'b1;
    end
  end

  assign dat_out.valid = dq_valid_q && !dq_fill_q;
  assign dat_out.data = dq_data_q;
  assign dat_out.poison = dq_poison_q;
  assign dat_fire = dat_out.valid && dat_out.ready;
  assign ent.dat_fire = dat_fire;
  assign ent.dat_idx = dq_f_q;

  // a FwdGetS of a dirty line sends the same line twice, Data and then ShWb
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dq_valid_q <= 1'b0;
      dq_fill_q <= 1'b0;
      dq_f_q <= '0;
      dq_data_q <= '0;
      dq_poison_q <= 1'b0;
    end else begin
      if (dat_load) begin
        dq_valid_q <= 1'b1;
        dq_fill_q <= 1'b1;
        dq_f_q <= FWD_W'(dat_pick);
      end else if (dq_fill_q) begin
        dq_fill_q   <= 1'b0;
        dq_data_q   <= ent.store_rdata[LINE_W-1:0];
        dq_poison_q <= ent.store_rdata[LINE_W];
      end else if (dat_fire && !(ent.need_data[dq_f_q] && ent.need_shwb[dq_f_q]))
        dq_valid_q <= 1'b0;
    end
  end

  // RSP messages
  logic [NUM_FWD-1:0] rsp_vec;
  logic [NUM_FWD-1:0] rsp_gnt;
  logic [FWD_W-1:0] rsp_pick;
  logic rsp_any;
  logic [4:0] rsp_type;
  line_addr_t rsp_addr;
  req_tag_t rsp_tag;
  logic [SEQ_W-1:0] rsp_seq;
  logic rsp_fire;

  always_comb begin
    // the answer to the home goes only after the data to the requester
    for (int f = 0; f < NUM_FWD; f++)
    rsp_vec[f] = ent.sending[f] && ent.need_rsp[f] && !ent.need_data[f];
  end

  bd_rr_arb #(
      .N(NUM_FWD),
      .HOLD(1'b1)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(rsp_vec),
      .advance(rsp_fire),
      .gnt(rsp_gnt),
      .gnt_idx(rsp_pick),
      .gnt_valid(rsp_any)
  );

  always_comb begin
    rsp_type = '0;
    rsp_addr = '0;
    rsp_tag  = '0;
    rsp_seq  = '0;
    for (int f = 0; f < NUM_FWD; f++) begin
      rsp_type = rsp_type | (ent.rsp_type[f] & {5{rsp_gnt[f]}});
      rsp_addr = rsp_addr | (ent.addr[f] & {LINE_ADDR_W{rsp_gnt[f]}});
      rsp_tag  = rsp_tag | (ent.rtag[f] & {$bits(req_tag_t) {rsp_gnt[f]}});
      rsp_seq  = rsp_seq | (ent.seq[f] & {SEQ_W{rsp_gnt[f]}});
    end
  end

  always_comb begin
    rsp_out.hdr = '0;
    rsp_out.hdr.msg_type = msg_type_e'(rsp_type);
    rsp_out.hdr.src = node_t'(cfg.cluster_id);
    rsp_out.hdr.dst = HOME_NODE;
    rsp_out.hdr.addr = rsp_addr;
    rsp_out.hdr.tag = rsp_tag;
    rsp_out.hdr.seq = rsp_seq;
  end

  assign rsp_out.valid = rsp_any;
  assign rsp_out.data = '0;
  assign rsp_out.poison = 1'b0;
  assign rsp_fire = rsp_out.valid && rsp_out.ready;
  assign ent.rsp_fire = rsp_fire;
  assign ent.rsp_idx = FWD_W'(rsp_pick);

endmodule
