module bd_bank_back
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bd_cfg_if.user cfg,
    bd_bank_pipe_if.back pipe,
    bd_evt_if.bank evt,
    bd_rsp_if.writer rsp,
    bd_wbb_alloc_if.bank wbb,
    bd_fwd_data_if.bank fwd_data,
    bd_err_if.src err
);

  typedef tag_t [NUM_WAYS-1:0] tag_set_t;
  typedef dir_entry_t [NUM_WAYS-1:0] dir_set_t;
  typedef logic [RSP_SLOT_W-1:0] slot_t;

  // Four updates cover the first bad read and the three passes that can follow
  // it into P3 before the front stops issuing anything but poison updates.
  localparam int POISON_SLOTS = 4;
  localparam int POISON_W = $clog2(POISON_SLOTS);

  // P2
  set_t p2_set;
  logic p2_held;
  slot_t p2_slot;
  logic p2_no_slot;
  logic p2_live;
  logic p2_act;
  bank_evt_t p2_evt;
  logic dec_evt_valid;
  logic p2_evt_valid;
  bank_evt_t dec_evt;
  logic dec_dir_we;
  way_t dec_dir_way;
  dir_entry_t dec_dir_entry;
  logic dec_lru_touch;
  way_t dec_lru_way;
  // verilator lint_off UNUSEDSIGNAL
  // a fill's tag write is known from the pass kind before the decode
  logic dec_tag_we;
  // verilator lint_on UNUSEDSIGNAL
  logic dec_data_en;
  logic dec_data_we;
  way_t dec_data_way;
  logic dec_rsp_write;
  core_rsp_op_e dec_rsp_op;
  logic dec_from_pass;
  logic dec_line_poison;
  logic dec_wbb_req;
  logic dec_wbb_write;
  logic dec_fwd_send;
  logic dec_fwd_dirty;
  logic dec_wb_not_owner;
  logic p2_dir_wr;
  dir_set_t p2_dir_next;
  logic p2_tag_wr;
  tag_set_t p2_tags_next;
  logic p2_data_wr;
  logic [POISON_SLOTS-1:0] poison_valid_q;
  line_addr_t [POISON_SLOTS-1:0] poison_addr_q;
  way_t [POISON_SLOTS-1:0] poison_way_q;
  logic [POISON_SLOTS-1:0] poison_kill;
  logic [POISON_W-1:0] poison_head;
  logic [POISON_W-1:0] poison_free;

  // P3
  logic p3_valid_q;
  pass_kind_e p3_kind_q;
  line_addr_t p3_addr_q;
  core_t p3_core_q;
  txn_id_t p3_id_q;
  set_t p3_set_q;
  way_t p3_way_q;
  logic p3_rsv_q;
  slot_t p3_slot_q;
  logic p3_rsp_write_q;
  core_rsp_op_e p3_rsp_op_q;
  logic p3_from_pass_q;
  logic p3_line_poison_q;
  logic p3_wbb_write_q;
  wbb_idx_t p3_wbb_idx_q;
  logic p3_fwd_send_q;
  logic p3_fwd_dirty_q;
  fwd_idx_t p3_fwd_q;
  logic p3_wb_not_owner_q;
  line_t p3_pass_data_q;
  logic p3_pass_poison_q;
  line_t array_data;
  logic [BEATS-1:0] array_poison;
  logic array_corrected;
  logic array_uncorrected;
  logic array_rsp_valid;
  line_t p3_line;
  logic [BEATS-1:0] p3_poison;
  logic p3_ecc_corr;
  logic p3_ecc_uncorr;
  logic poison_new;
  // word flags are folded into the line flags by the array
  // verilator lint_off UNUSEDSIGNAL
  logic [WORDS_PER_LINE-1:0] array_corrected_words;
  logic [WORDS_PER_LINE-1:0] array_uncorrected_words;
  // verilator lint_on UNUSEDSIGNAL

  // P4
  logic p4_valid_q;
  set_t p4_set_q;
  line_addr_t p4_addr_q;
  core_t p4_core_q;
  txn_id_t p4_id_q;
  logic p4_rsv_q;
  slot_t p4_slot_q;
  logic p4_rsp_write_q;
  core_rsp_op_e p4_rsp_op_q;
  logic p4_wbb_write_q;
  wbb_idx_t p4_wbb_idx_q;
  logic p4_fwd_send_q;
  logic p4_fwd_dirty_q;
  fwd_idx_t p4_fwd_q;
  line_t p4_line_q;
  logic [BEATS-1:0] p4_poison_q;

  // P2 decode
  assign p2_set = addr_set(pipe.p2_pass.addr);

  bd_bank_decode u_decode (
      .pass(pipe.p2_pass),
      .hit(pipe.p2_hit),
      .hit_way(pipe.p2_hit_way),
      .hit_entry(pipe.p2_hit_entry),
      .victim_found(pipe.p2_victim_found),
      .victim_way(pipe.p2_victim_way),
      .victim_entry(pipe.p2_victim_entry),
      .victim_addr(pipe.p2_victim_addr),
      .way_entry(pipe.p2_way_entry),
      .way_tag_match(pipe.p2_way_tag_match),
      .trk_hit(pipe.p2_trk_hit),
      .trk_owner(pipe.p2_trk_owner),
      .trk_remote(pipe.p2_trk_remote),
      .trk_mergeable(pipe.p2_trk_mergeable),
      .fwd_hit(pipe.p2_fwd_hit),
      .fwd_owner(pipe.p2_fwd_owner),
      .wbb_hit(pipe.p2_wbb_hit),
      .wbb_idx(pipe.p2_wbb_idx),
      .wbb_gnt(wbb.gnt),
      .wbb_gnt_idx(wbb.idx),
      .evt_valid(dec_evt_valid),
      .evt(dec_evt),
      .dir_we(dec_dir_we),
      .dir_way(dec_dir_way),
      .dir_entry(dec_dir_entry),
      .lru_touch(dec_lru_touch),
      .lru_way(dec_lru_way),
      .tag_we(dec_tag_we),
      .data_en(dec_data_en),
      .data_we(dec_data_we),
      .data_way(dec_data_way),
      .rsp_write(dec_rsp_write),
      .rsp_op(dec_rsp_op),
      .out_from_pass(dec_from_pass),
      .line_poison(dec_line_poison),
      .wbb_req(dec_wbb_req),
      .wbb_write(dec_wbb_write),
      .fwd_send(dec_fwd_send),
      .fwd_dirty(dec_fwd_dirty),
      .wb_not_owner(dec_wb_not_owner)
  );

  // A pass that would answer its core without a slot is retried and changes
  // nothing else. A dead pass (a poison update whose way was written, or a
  // request that ingress cancelled) changes nothing and makes no event; it
  // goes on to P4 only to give back the slot it may hold.
  assign p2_held = pipe.p2_rsv || pipe.p2_grant;
  assign p2_slot = pipe.p2_grant ? pipe.p2_grant_slot : pipe.p2_slot;
  assign p2_no_slot = dec_rsp_write && !p2_held;
  assign p2_live = !p2_no_slot && !pipe.p2_dead;
  assign p2_act = pipe.p2_valid && p2_live;

  always_comb begin
    p2_evt = dec_evt;
    if (p2_no_slot) begin
      p2_evt.kind = EVT_RETRY;
      p2_evt.msg_type = msg_type_e'({1'b0, pipe.p2_pass.kind});
    end
  end

  assign pipe.lru_touch = p2_act && dec_lru_touch;
  assign pipe.lru_way = dec_lru_way;

  // directory write, whole set
  assign p2_dir_wr = p2_act && dec_dir_we;

  always_comb begin
    p2_dir_next = pipe.p2_dir;
    p2_dir_next[dec_dir_way] = dec_dir_entry;
  end

  assign pipe.dir_wr = p2_dir_wr;
  assign pipe.dir_next = p2_dir_next;

  // Only a fill writes tags. It loads them into the front's tag write
  // register in its own P2 cycle, from the P2 registers, so a P0 slot that the
  // register closes does not wait for the decode.
  assign p2_tag_wr = pipe.p2_valid && (pipe.p2_pass.kind == PASS_FILL);

  always_comb begin
    p2_tags_next = pipe.p2_tags;
    p2_tags_next[pipe.p2_pass.way] = addr_tag(pipe.p2_pass.addr);
  end

  assign pipe.tag_wr = p2_tag_wr;
  assign pipe.tags_next = p2_tags_next;
  assign pipe.tag_wr_slot = p2_tag_wr;
  assign pipe.tag_wr_set = p2_set;
  assign pipe.tag_wr_tags = p2_tags_next;

  // data array access
  assign p2_data_wr = p2_act && dec_data_en && dec_data_we;
  assign pipe.data_wr = p2_data_wr;
  assign pipe.data_way = dec_data_way;

  bd_data_array u_data (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .req_valid(p2_act && dec_data_en),
      .req_write(dec_data_we),
      .req_index({p2_set, dec_data_way}),
      .req_data(pipe.p2_pass.data),
      .req_poison({BEATS{pipe.p2_pass.poison}}),
      .rsp_valid(array_rsp_valid),
      .rsp_data(array_data),
      .rsp_poison(array_poison),
      .rsp_corrected(array_corrected),
      .rsp_uncorrected(array_uncorrected),
      .rsp_corrected_words(array_corrected_words),
      .rsp_uncorrected_words(array_uncorrected_words)
  );

  // write-back buffer claim
  assign wbb.req = p2_act && dec_wbb_req;

  // event out, registered
  assign p2_evt_valid = pipe.p2_valid && dec_evt_valid && !pipe.p2_dead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt.valid <= 1'b0;
    end else begin
      evt.valid <= p2_evt_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe.p2_valid) evt.evt <= p2_evt;
  end

  // the RAC sends a miss to the fabric from this cycle's decision
  assign evt.p2_valid = p2_evt_valid;
  assign evt.p2_evt   = p2_evt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= pipe.p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe.p2_valid) begin
      p3_kind_q <= pipe.p2_pass.kind;
      p3_addr_q <= (pipe.p2_pass.kind == PASS_EVICT) ? pipe.p2_way_addr : pipe.p2_pass.addr;
      p3_core_q <= pipe.p2_pass.trk[TRK_W-1-:CORE_W];
      p3_id_q <= pipe.p2_pass.trk[TXN_ID_W-1:0];
      p3_set_q <= p2_set;
      p3_way_q <= dec_data_way;
      p3_rsv_q <= p2_held;
      p3_slot_q <= p2_slot;
      p3_rsp_write_q <= dec_rsp_write && p2_live;
      p3_rsp_op_q <= dec_rsp_op;
      p3_from_pass_q <= dec_from_pass;
      p3_line_poison_q <= dec_line_poison;
      p3_wbb_write_q <= dec_wbb_write && p2_live;
      p3_wbb_idx_q <= wbb.idx;
      p3_fwd_send_q <= dec_fwd_send && p2_live;
      p3_fwd_dirty_q <= dec_fwd_dirty;
      p3_fwd_q <= pipe.p2_pass.fwd;
      p3_wb_not_owner_q <= dec_wb_not_owner && p2_live;
      p3_pass_data_q <= pipe.p2_pass.data;
      p3_pass_poison_q <= pipe.p2_pass.poison;
    end
  end

  assign pipe.p3_valid = p3_valid_q;
  assign pipe.p3_set   = p3_set_q;

  // P3 data and check
  assign p3_ecc_corr   = p3_valid_q && array_rsp_valid && array_corrected;
  assign p3_ecc_uncorr = p3_valid_q && array_rsp_valid && array_uncorrected;

  always_comb begin
    if (p3_from_pass_q) begin
      p3_line   = p3_pass_data_q;
      p3_poison = {BEATS{p3_pass_poison_q}};
    end else begin
      p3_line   = array_data;
      p3_poison = array_poison | {BEATS{p3_line_poison_q}};
    end
  end

  // poison updates
  assign poison_new = p3_ecc_uncorr && !p3_line_poison_q;

  // A write to a way drops the poison updates still pending for it, because
  // the poison belongs to the data that was there when the error was found.
  for (genvar i = 0; i < POISON_SLOTS; i++) begin : g_poison_kill
    assign poison_kill[i] = p2_data_wr && p2_set == addr_set(
        poison_addr_q[i]
    ) && dec_data_way == poison_way_q[i];
  end

  always_comb begin
    poison_head = '0;
    poison_free = '0;
    for (int i = POISON_SLOTS - 1; i >= 0; i--) begin
      if (poison_valid_q[i]) poison_head = POISON_W'(i);
      if (!poison_valid_q[i]) poison_free = POISON_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison_valid_q <= '0;
    end else begin
      for (int i = 0; i < POISON_SLOTS; i++) begin
        if (poison_kill[i] || (pipe.poison_take && poison_head == POISON_W'(i)))
          poison_valid_q[i] <= 1'b0;
      end
      if (poison_new) poison_valid_q[poison_free] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (poison_new) begin
      poison_addr_q[poison_free] <= p3_addr_q;
      poison_way_q[poison_free]  <= p3_way_q;
    end
  end

  always_comb begin
    pipe.poison_pass = '0;
    pipe.poison_pass.kind = PASS_POISON;
    pipe.poison_pass.addr = poison_addr_q[poison_head];
    pipe.poison_pass.way = poison_way_q[poison_head];
  end

  assign pipe.poison_valid = poison_valid_q != '0;
  assign pipe.poison_kill  = poison_kill[poison_head];

  // error report, one a cycle, ecc first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid <= 1'b0;
    end else begin
      err.valid <= p3_ecc_corr || p3_ecc_uncorr || (p3_valid_q && p3_wb_not_owner_q);
    end
  end

  always_ff @(posedge clk) begin
    err.rec.addr <= p3_addr_q;
    err.rec.core <= p3_core_q;
    err.rec.src_node <= '0;
    if (p3_ecc_corr || p3_ecc_uncorr) begin
      err.rec.syndrome <= p3_ecc_uncorr ? SYN_ECC_UNCORRECTED : SYN_ECC_CORRECTED;
      err.rec.source   <= ERR_SRC_ECC;
      err.rec.msg_type <= 5'({1'b0, p3_kind_q});
    end else begin
      err.rec.syndrome <= SYN_WB_NOT_OWNER;
      err.rec.source   <= ERR_SRC_CORE;
      err.rec.msg_type <= 5'(SRSP_WBDATA);
    end
  end

  // P4 route
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p4_valid_q <= 1'b0;
    end else begin
      p4_valid_q <= p3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p3_valid_q) begin
      p4_set_q <= p3_set_q;
      p4_addr_q <= p3_addr_q;
      p4_core_q <= p3_core_q;
      p4_id_q <= p3_id_q;
      p4_rsv_q <= p3_rsv_q;
      p4_slot_q <= p3_slot_q;
      p4_rsp_write_q <= p3_rsp_write_q;
      p4_rsp_op_q <= p3_rsp_op_q;
      p4_wbb_write_q <= p3_wbb_write_q;
      p4_wbb_idx_q <= p3_wbb_idx_q;
      p4_fwd_send_q <= p3_fwd_send_q;
      p4_fwd_dirty_q <= p3_fwd_dirty_q;
      p4_fwd_q <= p3_fwd_q;
      p4_line_q <= p3_line;
      p4_poison_q <= p3_poison;
    end
  end

  assign pipe.p4_valid = p4_valid_q;
  assign pipe.p4_set = p4_set_q;

  // response buffer
  assign rsp.wr_valid = p4_valid_q && p4_rsv_q && p4_rsp_write_q;
  assign rsp.wr_core = p4_core_q;
  assign rsp.wr_slot = p4_slot_q;
  assign rsp.cancel_valid = p4_valid_q && p4_rsv_q && !p4_rsp_write_q;
  assign rsp.cancel_core = p4_core_q;
  assign rsp.cancel_slot = p4_slot_q;

  always_comb begin
    rsp.wr_line = '0;
    rsp.wr_line.op = p4_rsp_op_q;
    rsp.wr_line.addr = p4_addr_q;
    if (p4_rsp_op_q != RSP_WBACK) rsp.wr_line.id = p4_id_q;
    if (p4_rsp_op_q inside {RSP_DATAS, RSP_DATAE, RSP_DATAM}) begin
      rsp.wr_line.data   = p4_line_q;
      rsp.wr_line.poison = p4_poison_q;
    end
  end

  // write-back buffer
  assign wbb.wr_valid = p4_valid_q && p4_wbb_write_q;
  assign wbb.wr_idx = p4_wbb_idx_q;
  assign wbb.wr_addr = p4_addr_q;
  assign wbb.wr_data = p4_line_q;
  assign wbb.wr_poison = |p4_poison_q;

  // forward handler
  assign fwd_data.valid = p4_valid_q && p4_fwd_send_q;
  assign fwd_data.fwd = p4_fwd_q;
  assign fwd_data.data = p4_line_q;
  assign fwd_data.poison = |p4_poison_q;
  assign fwd_data.dirty = p4_fwd_dirty_q;

endmodule
