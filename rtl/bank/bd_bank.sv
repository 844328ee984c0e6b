module bd_bank
  import bd_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic clk,
    input logic rst_n,
    bd_init_if.user init,
    bd_cfg_if.user cfg,
    bd_req_if.dst new_req,
    bd_pass_if.dst fill,
    bd_pass_if.dst done,
    bd_pass_if.dst fwd,
    bd_pass_if.dst wb,
    bd_pass_if.dst replay,
    bd_lookup_if.bank lookup,
    bd_evt_if.bank evt,
    bd_rsp_if.writer rsp,
    bd_wbb_alloc_if.bank wbb,
    bd_fwd_data_if.bank fwd_data,
    bd_err_if.src err
);

  // sources, highest priority first
  localparam int SRC_POISON = 0;
  localparam int SRC_FILL = 1;
  localparam int SRC_DONE = 2;
  localparam int SRC_FWD = 3;
  localparam int SRC_WB = 4;
  localparam int SRC_REPLAY = 5;
  localparam int SRC_NEW = 6;
  localparam int NUM_SRC = 7;
  localparam int SRC_W = $clog2(NUM_SRC);
  localparam bank_t BANK_ID = bank_t'(BANK);

  typedef tag_t [NUM_WAYS-1:0] tag_set_t;
  typedef dir_entry_t [NUM_WAYS-1:0] dir_set_t;
  typedef logic [RSP_SLOT_W-1:0] slot_t;

  // P0
  logic p0_open;
  logic [NUM_SRC-1:0] src_valid;
  logic [NUM_SRC-1:0] src_rsv;
  core_t [NUM_SRC-1:0] src_core;
  pass_t [NUM_SRC-1:0] src_pass;
  logic [NUM_SRC-1:0] src_take;
  logic issue;
  logic [SRC_W-1:0] issue_src;
  pass_t p0_pass;
  set_t p0_set;
  pass_t new_pass;
  logic poison_pend_q;
  pass_t poison_pass_q;

  // P1
  logic p1_valid_q;
  pass_t p1_pass_q;
  logic p1_rsv_q;
  slot_t p1_slot_q;
  logic p1_dead_q;
  tag_set_t p1_tags_q;
  logic p1_tags_ram_q;
  dir_set_t p1_dir_q;
  logic p1_dir_ram_q;
  tag_set_t tag_rd;
  dir_set_t dir_rd;
  tag_set_t p1_tags;
  dir_set_t p1_dir;
  set_t p1_set;
  tag_t p1_tag;
  logic p1_hold;
  logic p1_advance;
  logic [NUM_WAYS-1:0] p1_match;
  logic p1_hit;
  way_t p1_hit_way;
  logic [NUM_WAYS-1:0] p1_busy;
  logic [NUM_WAYS-1:0] p1_invalid;
  logic [NUM_WAYS-1:0] p1_no_l1;
  logic p1_victim_found;
  way_t p1_victim_way;

  // P2
  logic p2_valid_q;
  pass_t p2_pass_q;
  logic p2_rsv_q;
  slot_t p2_slot_q;
  logic p2_dead_q;
  tag_set_t p2_tags_q;
  dir_set_t p2_dir_q;
  logic p2_hit_q;
  way_t p2_hit_way_q;
  dir_entry_t p2_hit_entry_q;
  logic p2_victim_found_q;
  way_t p2_victim_way_q;
  dir_entry_t p2_victim_entry_q;
  line_addr_t p2_victim_addr_q;
  dir_entry_t p2_way_entry_q;
  logic p2_way_tag_match_q;
  line_addr_t p2_way_addr_q;
  logic p2_trk_hit_q;
  trk_idx_t p2_trk_owner_q;
  logic p2_trk_remote_q;
  logic p2_trk_mergeable_q;
  logic p2_fwd_hit_q;
  fwd_idx_t p2_fwd_owner_q;
  logic p2_wbb_hit_q;
  wbb_idx_t p2_wbb_idx_q;
  set_t p2_set;

  logic dec_evt_valid;
  bank_evt_t dec_evt;
  logic dec_dir_we;
  way_t dec_dir_way;
  dir_entry_t dec_dir_entry;
  logic dec_lru_touch;
  way_t dec_lru_way;
  logic dec_tag_we;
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

  logic dir_wr_en;
  set_t dir_wr_set;
  dir_set_t dir_wr_entries;
  logic p2_dir_wr;
  dir_set_t p2_dir_next;
  logic p2_tag_wr;
  tag_set_t p2_tags_next;
  logic tag_wr_q;
  set_t tag_wr_set_q;
  tag_set_t tag_wr_tags_q;
  logic p2_data_wr;
  logic poison_kill_pend;
  logic poison_kill_p0;
  logic poison_kill_p1;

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

  // sources
  always_comb begin
    new_pass = '0;
    new_pass.kind = PASS_REQ;
    new_pass.addr = new_req.req.addr;
    new_pass.trk = {new_req.req.core, new_req.req.id};
    new_pass.op = new_req.req.op;
  end

  assign src_valid[SRC_POISON] = poison_pend_q;
  assign src_valid[SRC_FILL] = fill.valid;
  assign src_valid[SRC_DONE] = done.valid;
  assign src_valid[SRC_FWD] = fwd.valid;
  assign src_valid[SRC_WB] = wb.valid;
  assign src_valid[SRC_REPLAY] = replay.valid;
  assign src_valid[SRC_NEW] = new_req.valid;

  assign src_pass[SRC_POISON] = poison_pass_q;
  assign src_pass[SRC_FILL] = fill.pass;
  assign src_pass[SRC_DONE] = done.pass;
  assign src_pass[SRC_FWD] = fwd.pass;
  assign src_pass[SRC_WB] = wb.pass;
  assign src_pass[SRC_REPLAY] = replay.pass;
  assign src_pass[SRC_NEW] = new_pass;

  // passes that may answer a core hold a response line first
  always_comb begin
    src_rsv = '0;
    src_rsv[SRC_DONE] = done.pass.kind == PASS_SNPDONE;
    src_rsv[SRC_WB] = 1'b1;
    src_rsv[SRC_REPLAY] = 1'b1;
    src_rsv[SRC_NEW] = 1'b1;
    for (int s = 0; s < NUM_SRC; s++) src_core[s] = src_pass[s].trk[TRK_W-1-:CORE_W];
  end

  // P0 arbitration
  assign p0_open = rst_n && !init.sweep_valid && !tag_wr_q && (!p1_valid_q || !p1_hold);

  bd_bank_arb #(
      .NUM_SRC  (NUM_SRC),
      .SHARE_SRC(SRC_NEW)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .open(p0_open),
      .src_valid(src_valid),
      .src_rsv(src_rsv),
      .src_core(src_core),
      .src_take(src_take),
      .rsv_valid(rsp.rsv_valid),
      .rsv_core(rsp.rsv_core),
      .rsv_grant(rsp.rsv_grant),
      .issue(issue),
      .issue_src(issue_src)
  );

  assign fill.ready = src_take[SRC_FILL];
  assign done.ready = src_take[SRC_DONE];
  assign fwd.ready = src_take[SRC_FWD];
  assign wb.ready = src_take[SRC_WB];
  assign replay.ready = src_take[SRC_REPLAY];
  assign new_req.ready = src_take[SRC_NEW];

  assign p0_pass = src_pass[issue_src];
  assign p0_set = addr_set(p0_pass.addr);

  // tag and directory reads
  bd_tag_array u_tags (
      .clk(clk),
      .rd_en(issue),
      .rd_set(p0_set),
      .rd_tags(tag_rd),
      .wr_en(tag_wr_q),
      .wr_set(tag_wr_set_q),
      .wr_tags(tag_wr_tags_q)
  );

  bd_dir_array u_dir (
      .clk(clk),
      .rd_en(issue),
      .rd_set(p0_set),
      .rd_entries(dir_rd),
      .wr_en(dir_wr_en),
      .wr_set(dir_wr_set),
      .wr_entries(dir_wr_entries)
  );

  // P1 views, with P2 writes bypassed in
  assign p1_tags = p1_tags_ram_q ? tag_rd : p1_tags_q;
  assign p1_dir  = p1_dir_ram_q ? dir_rd : p1_dir_q;
  assign p1_set  = addr_set(p1_pass_q.addr);
  assign p1_tag  = addr_tag(p1_pass_q.addr);

  // hazard hold
  always_comb begin
    p1_hold = 1'b0;
    if (p2_valid_q && p2_set == p1_set) p1_hold = 1'b1;
    if (p3_valid_q && p3_set_q == p1_set) p1_hold = 1'b1;
    if (p4_valid_q && p4_set_q == p1_set) p1_hold = 1'b1;
    p1_hold = p1_hold && p1_valid_q;
  end

  assign p1_advance = p1_valid_q && !p1_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else if (issue) begin
      p1_valid_q <= 1'b1;
    end else if (p1_advance) begin
      p1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      p1_pass_q <= p0_pass;
      p1_rsv_q <= src_rsv[issue_src];
      p1_slot_q <= rsp.rsv_slot;
      p1_dead_q <= poison_kill_p0;
      p1_tags_ram_q <= !(p2_tag_wr && p2_set == p0_set);
      p1_tags_q <= p2_tags_next;
      p1_dir_ram_q <= !(p2_dir_wr && p2_set == p0_set);
      p1_dir_q <= p2_dir_next;
    end else if (p1_valid_q) begin
      p1_dead_q <= p1_dead_q || poison_kill_p1;
      p1_tags_ram_q <= 1'b0;
      p1_dir_ram_q <= 1'b0;
      if (p2_tag_wr && p2_set == p1_set) p1_tags_q <= p2_tags_next;
      else p1_tags_q <= p1_tags;
      if (p2_dir_wr && p2_set == p1_set) p1_dir_q <= p2_dir_next;
      else p1_dir_q <= p1_dir;
    end
  end

  // compare
  always_comb begin
    p1_hit_way = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      p1_match[w] = (p1_tags[w] == p1_tag) && (p1_dir[w].state != CL_I);
      // a way whose line another transaction holds is never a victim
      p1_busy[w] = p1_dir[w].busy || lookup.trk_locked_ways[w] || lookup.fwd_locked_ways[w];
      p1_invalid[w] = p1_dir[w].state == CL_I;
      p1_no_l1[w] = p1_dir[w].sharers == '0;
    end
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (p1_match[w]) p1_hit_way = way_t'(w);
    end
  end

  assign p1_hit = p1_match != '0;

  bd_bank_plru u_plru (
      .clk(clk),
      .rst_n(rst_n),
      .rd_set(p1_set),
      .busy(p1_busy),
      .invalid(p1_invalid),
      .no_l1(p1_no_l1),
      .victim_found(p1_victim_found),
      .victim_way(p1_victim_way),
      .touch_valid(p2_valid_q && dec_lru_touch),
      .touch_set(p2_set),
      .touch_way(dec_lru_way)
  );

  // line lock and write-back buffer lookup
  assign lookup.valid = p1_valid_q;
  assign lookup.addr  = p1_pass_q.addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_advance) begin
      p2_pass_q <= p1_pass_q;
      p2_rsv_q <= p1_rsv_q;
      p2_slot_q <= p1_slot_q;
      p2_dead_q <= p1_dead_q || poison_kill_p1;
      p2_tags_q <= (p2_tag_wr && p2_set == p1_set) ? p2_tags_next : p1_tags;
      p2_dir_q <= p1_dir;
      p2_hit_q <= p1_hit;
      p2_hit_way_q <= p1_hit_way;
      p2_hit_entry_q <= p1_dir[p1_hit_way];
      p2_victim_found_q <= p1_victim_found;
      p2_victim_way_q <= p1_victim_way;
      p2_victim_entry_q <= p1_dir[p1_victim_way];
      p2_victim_addr_q <= make_addr(BANK_ID, p1_set, p1_tags[p1_victim_way]);
      p2_way_entry_q <= p1_dir[p1_pass_q.way];
      p2_way_tag_match_q <= p1_tags[p1_pass_q.way] == p1_tag;
      p2_way_addr_q <= make_addr(BANK_ID, p1_set, p1_tags[p1_pass_q.way]);
      p2_trk_hit_q <= lookup.trk_hit;
      p2_trk_owner_q <= lookup.trk_owner;
      p2_trk_remote_q <= lookup.trk_remote;
      p2_trk_mergeable_q <= lookup.trk_mergeable;
      p2_fwd_hit_q <= lookup.fwd_hit;
      p2_fwd_owner_q <= lookup.fwd_owner;
      p2_wbb_hit_q <= lookup.wbb_hit;
      p2_wbb_idx_q <= lookup.wbb_idx;
    end
  end

  // P2 decode
  assign p2_set = addr_set(p2_pass_q.addr);

  bd_bank_decode u_decode (
      .pass(p2_pass_q),
      .hit(p2_hit_q),
      .hit_way(p2_hit_way_q),
      .hit_entry(p2_hit_entry_q),
      .victim_found(p2_victim_found_q),
      .victim_way(p2_victim_way_q),
      .victim_entry(p2_victim_entry_q),
      .victim_addr(p2_victim_addr_q),
      .way_entry(p2_way_entry_q),
      .way_tag_match(p2_way_tag_match_q),
      .trk_hit(p2_trk_hit_q),
      .trk_owner(p2_trk_owner_q),
      .trk_remote(p2_trk_remote_q),
      .trk_mergeable(p2_trk_mergeable_q),
      .fwd_hit(p2_fwd_hit_q),
      .fwd_owner(p2_fwd_owner_q),
      .wbb_hit(p2_wbb_hit_q),
      .wbb_idx(p2_wbb_idx_q),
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

  // directory write, whole set
  assign p2_dir_wr = p2_valid_q && dec_dir_we && !p2_dead_q;

  always_comb begin
    p2_dir_next = p2_dir_q;
    p2_dir_next[dec_dir_way] = dec_dir_entry;
  end

  always_comb begin
    if (init.sweep_valid) begin
      dir_wr_en = 1'b1;
      dir_wr_set = init.sweep_set;
      dir_wr_entries = '0;
    end else begin
      dir_wr_en = p2_dir_wr;
      dir_wr_set = p2_set;
      dir_wr_entries = p2_dir_next;
    end
  end

  // tag write goes out in the next read slot
  assign p2_tag_wr = p2_valid_q && dec_tag_we;

  always_comb begin
    p2_tags_next = p2_tags_q;
    p2_tags_next[p2_pass_q.way] = addr_tag(p2_pass_q.addr);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_wr_q <= 1'b0;
    end else begin
      tag_wr_q <= p2_tag_wr;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_tag_wr) begin
      tag_wr_set_q  <= p2_set;
      tag_wr_tags_q <= p2_tags_next;
    end
  end

  // data array access
  assign p2_data_wr = p2_valid_q && dec_data_en && dec_data_we;

  bd_data_array u_data (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .req_valid(p2_valid_q && dec_data_en),
      .req_write(dec_data_we),
      .req_index({p2_set, dec_data_way}),
      .req_data(p2_pass_q.data),
      .req_poison({BEATS{p2_pass_q.poison}}),
      .rsp_valid(array_rsp_valid),
      .rsp_data(array_data),
      .rsp_poison(array_poison),
      .rsp_corrected(array_corrected),
      .rsp_uncorrected(array_uncorrected),
      .rsp_corrected_words(array_corrected_words),
      .rsp_uncorrected_words(array_uncorrected_words)
  );

  // write-back buffer claim
  assign wbb.req = p2_valid_q && dec_wbb_req;

  // event out, registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt.valid <= 1'b0;
    end else begin
      evt.valid <= p2_valid_q && dec_evt_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) evt.evt <= dec_evt;
  end

  // the RAC sends a miss to the fabric from this cycle's decision
  assign evt.p2_valid = p2_valid_q && dec_evt_valid;
  assign evt.p2_evt = dec_evt;

  // A write to a way drops any poison update still pending for it, because
  // the poison belongs to the data that was there when the error was found.
  assign poison_kill_pend = p2_data_wr && p2_set == addr_set(
      poison_pass_q.addr
  ) && dec_data_way == poison_pass_q.way;
  assign poison_kill_p0 = poison_kill_pend && issue && issue_src == SRC_W'(SRC_POISON);
  assign poison_kill_p1 = p2_data_wr && p1_valid_q && p1_pass_q.kind == PASS_POISON &&
      p2_set == p1_set && dec_data_way == p1_pass_q.way;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      p3_kind_q <= p2_pass_q.kind;
      p3_addr_q <= (p2_pass_q.kind == PASS_EVICT) ? p2_way_addr_q : p2_pass_q.addr;
      p3_core_q <= p2_pass_q.trk[TRK_W-1-:CORE_W];
      p3_id_q <= p2_pass_q.trk[TXN_ID_W-1:0];
      p3_set_q <= p2_set;
      p3_way_q <= dec_data_way;
      p3_rsv_q <= p2_rsv_q;
      p3_slot_q <= p2_slot_q;
      p3_rsp_write_q <= dec_rsp_write;
      p3_rsp_op_q <= dec_rsp_op;
      p3_from_pass_q <= dec_from_pass;
      p3_line_poison_q <= dec_line_poison;
      p3_wbb_write_q <= dec_wbb_write;
      p3_wbb_idx_q <= wbb.idx;
      p3_fwd_send_q <= dec_fwd_send;
      p3_fwd_dirty_q <= dec_fwd_dirty;
      p3_fwd_q <= p2_pass_q.fwd;
      p3_wb_not_owner_q <= dec_wb_not_owner;
      p3_pass_data_q <= p2_pass_q.data;
      p3_pass_poison_q <= p2_pass_q.poison;
    end
  end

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

  // poison update pass
  assign poison_new = p3_ecc_uncorr && !p3_line_poison_q &&
      (!poison_pend_q || src_take[SRC_POISON] || poison_kill_pend);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison_pend_q <= 1'b0;
    end else if (poison_new) begin
      poison_pend_q <= 1'b1;
    end else if (src_take[SRC_POISON] || poison_kill_pend) begin
      poison_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (poison_new) begin
      poison_pass_q <= '0;
      poison_pass_q.kind <= PASS_POISON;
      poison_pass_q.addr <= p3_addr_q;
      poison_pass_q.way <= p3_way_q;
    end
  end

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
