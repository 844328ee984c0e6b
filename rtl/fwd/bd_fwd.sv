module bd_fwd
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bd_cfg_if.user cfg,
    bd_fab_rx_if.dst fwd_in,
    bd_pass_if.src pass[NUM_BANKS],
    bd_evt_if.listen evt[NUM_BANKS],
    bd_fwd_data_if.fwd_h fwd_data[NUM_BANKS],
    bd_wbb_read_if.fwd_h wbb_rd,
    bd_snp_if.src snp[NUM_CORES],
    bd_srsp_if.dst srsp[NUM_CORES],
    bd_wake_if.fwd_h wake,
    bd_fab_tx_if.src rsp_out,
    bd_fab_tx_if.src dat_out,
    bd_lookup_if.fwd lookup[NUM_BANKS],
    bd_err_if.src err
);

  localparam int BUF_W = LINE_W + 1;

  typedef enum logic [3:0] {
    F_IDLE,
    F_PASS,
    F_OFFER,
    F_RES,
    F_WAKE,
    F_SNOOP,
    F_DONE,
    F_DATA,
    F_WBB,
    F_WBB_WAIT,
    F_SEND,
    F_ILLEGAL
  } fwd_state_e;

  fwd_state_e st_q[NUM_FWD];
  msg_type_e type_q[NUM_FWD];
  line_addr_t addr_q[NUM_FWD];
  req_tag_t rtag_q[NUM_FWD];
  logic [SEQ_W-1:0] seq_q[NUM_FWD];
  core_snp_op_e snp_op_q[NUM_FWD];
  core_vec_t snp_todo_q[NUM_FWD];
  core_vec_t snp_pend_q[NUM_FWD];
  core_vec_t recall_cores_q[NUM_FWD];
  wbb_idx_t wbb_q[NUM_FWD];
  msg_type_e rsp_type_q[NUM_FWD];
  logic [NUM_FWD-1:0] recalling_q;
  way_t recall_way_q[NUM_FWD];
  logic [NUM_FWD-1:0] woken_q;
  logic [NUM_FWD-1:0] rc_data_q;
  logic [NUM_FWD-1:0] ans_ok_q;
  logic [NUM_FWD-1:0] ans_dirty_q;
  logic [NUM_FWD-1:0] need_data_q;
  logic [NUM_FWD-1:0] need_shwb_q;
  logic [NUM_FWD-1:0] need_rsp_q;

  // flattened interface arrays
  logic ev_valid[NUM_BANKS];
  bank_evt_t ev[NUM_BANKS];
  logic pass_ready[NUM_BANKS];
  logic [NUM_BANKS-1:0] pass_valid;
  pass_t pass_out;
  logic fd_valid[NUM_BANKS];
  fwd_idx_t fd_fwd[NUM_BANKS];
  line_t fd_data[NUM_BANKS];
  logic fd_poison[NUM_BANKS];
  logic fd_dirty[NUM_BANKS];
  line_addr_t lk_addr[NUM_BANKS];
  logic [NUM_BANKS-1:0] lk_hit;
  fwd_idx_t lk_owner[NUM_BANKS];
  logic [NUM_BANKS-1:0][NUM_WAYS-1:0] lk_ways;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign ev_valid[b] = evt[b].valid;
    assign ev[b] = evt[b].evt;
    assign pass_ready[b] = pass[b].ready;
    assign pass[b].valid = pass_valid[b];
    assign pass[b].pass = pass_out;
    assign fd_valid[b] = fwd_data[b].valid;
    assign fd_fwd[b] = fwd_data[b].fwd;
    assign fd_data[b] = fwd_data[b].data;
    assign fd_poison[b] = fwd_data[b].poison;
    assign fd_dirty[b] = fwd_data[b].dirty;
    assign lk_addr[b] = lookup[b].addr;
    assign lookup[b].fwd_hit = lk_hit[b];
    assign lookup[b].fwd_owner = lk_owner[b];
    assign lookup[b].fwd_locked_ways = lk_ways[b];
  end

  logic snp_ready[NUM_CORES];
  logic [NUM_CORES-1:0] snp_valid;
  snoop_t [NUM_CORES-1:0] snp_msg;
  logic [NUM_CORES-1:0] srsp_valid;
  srsp_line_t srsp_msg[NUM_CORES];
  logic [NUM_CORES-1:0] srsp_ready;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    assign snp_ready[c] = snp[c].ready;
    assign snp[c].valid = snp_valid[c];
    assign snp[c].snp = snp_msg[c];
    assign srsp_valid[c] = srsp[c].valid;
    assign srsp_msg[c] = srsp[c].srsp;
    assign srsp[c].ready = srsp_ready[c];
  end

  // recall lock seen by the banks' P1 lookups
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      lk_hit[b]   = 1'b0;
      lk_owner[b] = '0;
      lk_ways[b]  = '0;
      for (int f = NUM_FWD - 1; f >= 0; f--) begin
        if (recalling_q[f] && addr_q[f] == lk_addr[b]) begin
          lk_hit[b]   = 1'b1;
          lk_owner[b] = FWD_W'(f);
        end
        if (recalling_q[f] && same_set(addr_q[f], lk_addr[b])) lk_ways[b][recall_way_q[f]] = 1'b1;
      end
    end
  end

  // intake and the sequence window
  logic [NUM_FWD-1:0] free_vec;
  fwd_idx_t free_idx;
  logic in_take;
  logic in_bad;
  syndrome_e seq_syn;
  logic err_in_q;
  err_rec_t err_in_rec_q;
  logic [NUM_FWD-1:0] answered;
  logic [SEQ_W-1:0] answer_seq[NUM_FWD];

  always_comb begin
    free_idx = '0;
    for (int f = NUM_FWD - 1; f >= 0; f--) begin
      free_vec[f] = (st_q[f] == F_IDLE);
      if (free_vec[f]) free_idx = FWD_W'(f);
    end
  end

  assign fwd_in.ready = (free_vec != '0) && !err_in_q;
  assign in_take = fwd_in.valid && fwd_in.ready && (seq_syn == SYN_NONE);
  assign in_bad = fwd_in.valid && fwd_in.ready && (seq_syn != SYN_NONE);

  always_comb begin
    for (int f = 0; f < NUM_FWD; f++) answer_seq[f] = seq_q[f];
  end

  bd_fwd_window u_window (
      .clk(clk),
      .rst_n(rst_n),
      .check_seq(fwd_in.hdr.seq),
      .check_syn(seq_syn),
      .accept(in_take),
      .answer_valid(answered),
      .answer_seq(answer_seq)
  );

  // line store: recalled data, then the line for the answers
  logic store_we;
  fwd_idx_t store_waddr;
  logic [BUF_W-1:0] store_wdata;
  logic store_re;
  fwd_idx_t store_raddr;
  logic [BUF_W-1:0] store_rdata;

  bd_ram_1r1w #(
      .DEPTH(NUM_FWD),
      .WIDTH(BUF_W)
  ) u_store (
      .clk  (clk),
      .ren  (store_re),
      .raddr(store_raddr),
      .rdata(store_rdata),
      .wen  (store_we),
      .waddr(store_waddr),
      .wdata(store_wdata)
  );

  // bank data and write-back buffer data wait in staging for the store's write port
  logic [NUM_BANKS-1:0] stg_q;
  fwd_idx_t stg_fwd_q[NUM_BANKS];
  line_t stg_data_q[NUM_BANKS];
  logic [NUM_BANKS-1:0] stg_poison_q;
  logic [NUM_BANKS-1:0] stg_dirty_q;
  logic wst_q;
  fwd_idx_t wst_fwd_q;
  line_t wst_data_q;
  logic wst_poison_q;
  bank_t stg_bank;
  logic stg_write;
  logic wst_write;

  always_comb begin
    stg_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (stg_q[b]) stg_bank = BANK_W'(b);
    end
  end

  assign wst_write = wst_q;
  assign stg_write = !wst_q && (stg_q != '0);

  // snoop responses, one core a cycle, only while the write port is free
  logic [CORE_W-1:0] srsp_pick;
  logic srsp_any;
  logic srsp_open;
  logic srsp_take;
  // verilator lint_off UNUSEDSIGNAL
  // the port names the core, and the transaction id belongs to GrantAck only
  srsp_line_t srsp_cur;
  // verilator lint_on UNUSEDSIGNAL
  fwd_idx_t srsp_f;
  logic srsp_ok;
  logic srsp_data;
  logic err_srsp_q;
  err_rec_t err_srsp_rec_q;

  assign srsp_open = !wst_q && (stg_q == '0) && !err_srsp_q;

  bd_rr_arb #(
      .N(NUM_CORES)
  ) u_srsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(srsp_valid),
      .advance(srsp_take),
      // verilator lint_off PINCONNECTEMPTY
      // the index is enough, the one-hot grant is not used
      .gnt(),
      // verilator lint_on PINCONNECTEMPTY
      .gnt_idx(srsp_pick),
      .gnt_valid(srsp_any)
  );

  always_comb begin
    srsp_ready = '0;
    if (srsp_any && srsp_open) srsp_ready[srsp_pick] = 1'b1;
  end

  assign srsp_take = srsp_any && srsp_open;
  assign srsp_cur = srsp_msg[srsp_pick];
  assign srsp_f = srsp_cur.tag[FWD_W-1:0];
  assign srsp_ok = srsp_cur.tag[SNP_TAG_FWD_BIT] && (srsp_cur.tag[SNP_TAG_FWD_BIT-1:FWD_W] == '0) &&
      (st_q[srsp_f] == F_SNOOP) && snp_pend_q[srsp_f][srsp_pick] &&
      (srsp_cur.addr == addr_q[srsp_f]) &&
      (srsp_cur.op == SRSP_SNPACK || srsp_cur.op == SRSP_SNPACKDATA);
  assign srsp_data = srsp_take && srsp_ok && (srsp_cur.op == SRSP_SNPACKDATA);

  always_comb begin
    store_we = wst_write || stg_write || srsp_data;
    if (wst_write) begin
      store_waddr = wst_fwd_q;
      store_wdata = {wst_poison_q, wst_data_q};
    end else if (stg_write) begin
      store_waddr = stg_fwd_q[stg_bank];
      store_wdata = {stg_poison_q[stg_bank], stg_data_q[stg_bank]};
    end else begin
      store_waddr = srsp_f;
      store_wdata = {|srsp_cur.poison, srsp_cur.data};
    end
  end

  // pass offers, one at a time, the line loaded from the store a cycle before
  logic [NUM_BANKS-1:0] bank_busy_q;
  logic [NUM_BANKS-1:0] bank_data_q;
  logic [NUM_BANKS-1:0] bank_open;
  logic [NUM_BANKS-1:0] bank_want;
  logic [FWD_W-1:0] bank_pick[NUM_BANKS];
  bank_t offer_bank;
  logic [FWD_W-1:0] offer_pick;
  logic offer_any;
  logic off_load;
  logic off_valid_q;
  fwd_idx_t off_f_q;
  logic off_done_q;
  logic off_fill_q;
  bank_t off_bank;
  logic off_fire;
  line_t off_data_q;
  logic off_poison_q;

  // Entries are picked round-robin within their bank, then banks round-robin among the
  // open ones. A single pointer over all entries starves an entry whose bank was just
  // offered, because the rest of that bank's entries are skipped on every pass.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_offer
    logic [NUM_FWD-1:0] want;

    always_comb begin
      for (int f = 0; f < NUM_FWD; f++)
      want[f] = (st_q[f] == F_PASS || st_q[f] == F_DONE) && addr_bank(addr_q[f]) == BANK_W'(b);
    end

    bd_rr_arb #(
        .N(NUM_FWD)
    ) u_entry_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(want),
        .advance(off_load && offer_bank == BANK_W'(b)),
        // verilator lint_off PINCONNECTEMPTY
        // the index is enough, the one-hot grant is not used
        .gnt(),
        // verilator lint_on PINCONNECTEMPTY
        .gnt_idx(bank_pick[b]),
        .gnt_valid(bank_want[b])
    );
  end

  assign bank_open = ~bank_busy_q & ~bank_data_q & ~stg_q;

  bd_rr_arb #(
      .N(NUM_BANKS)
  ) u_offer_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(bank_want & bank_open),
      .advance(off_load),
      // verilator lint_off PINCONNECTEMPTY
      // the index is enough, the one-hot grant is not used
      .gnt(),
      // verilator lint_on PINCONNECTEMPTY
      .gnt_idx(offer_bank),
      .gnt_valid(offer_any)
  );

  assign offer_pick = bank_pick[offer_bank];

  assign off_load   = offer_any && !off_valid_q;
  assign off_bank   = addr_bank(addr_q[off_f_q]);

  always_comb begin
    pass_out = '0;
    pass_out.kind = off_done_q ? PASS_FWDDONE : PASS_FWD;
    pass_out.addr = addr_q[off_f_q];
    pass_out.fwd = off_f_q;
    pass_out.fwd_type = type_q[off_f_q];
    pass_out.cores = off_done_q ? recall_cores_q[off_f_q] : '0;
    pass_out.has_data = off_done_q && rc_data_q[off_f_q];
    pass_out.dirty = off_done_q && rc_data_q[off_f_q];
    pass_out.poison = off_done_q && rc_data_q[off_f_q] && off_poison_q;
    pass_out.data = off_data_q;
  end

  always_comb begin
    pass_valid = '0;
    if (off_valid_q && !off_fill_q) pass_valid[off_bank] = 1'b1;
  end

  assign off_fire = off_valid_q && !off_fill_q && pass_ready[off_bank];

  // answers: DAT messages from a register loaded out of the store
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
    dat_vec[f] = (st_q[f] == F_SEND) && (need_data_q[f] || need_shwb_q[f]);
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
  assign dat_load = dat_any && !dq_valid_q && !off_load;
  assign store_re = off_load || dat_load;
  assign store_raddr = off_load ? FWD_W'(offer_pick) : FWD_W'(dat_pick);

  always_comb begin
    dat_out.hdr = '0;
    dat_out.hdr.src = node_t'(cfg.cluster_id);
    dat_out.hdr.addr = addr_q[dq_f_q];
    dat_out.hdr.tag = rtag_q[dq_f_q];
    dat_out.hdr.seq = seq_q[dq_f_q];
    if (need_data_q[dq_f_q]) begin
      dat_out.hdr.msg_type = MSG_DATA;
      dat_out.hdr.dst = node_t'(rtag_q[dq_f_q].cluster);
      if (type_q[dq_f_q] == MSG_FWDGETS) dat_out.hdr.grant = GRANT_S;
      else dat_out.hdr.grant = ans_dirty_q[dq_f_q] ? GRANT_M : GRANT_E;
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

  // answers on RSP
  logic [NUM_FWD-1:0] rsp_vec;
  logic [FWD_W-1:0] rsp_pick;
  logic rsp_any;
  logic rsp_fire;

  always_comb begin
    // the answer to the home goes only after the data to the requester
    for (int f = 0; f < NUM_FWD; f++)
    rsp_vec[f] = (st_q[f] == F_SEND) && need_rsp_q[f] && !need_data_q[f];
  end

  bd_rr_arb #(
      .N(NUM_FWD),
      .HOLD(1'b1)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(rsp_vec),
      .advance(rsp_fire),
      // verilator lint_off PINCONNECTEMPTY
      // the index is enough, the one-hot grant is not used
      .gnt(),
      // verilator lint_on PINCONNECTEMPTY
      .gnt_idx(rsp_pick),
      .gnt_valid(rsp_any)
  );

  always_comb begin
    rsp_out.hdr = '0;
    rsp_out.hdr.msg_type = rsp_type_q[rsp_pick];
    rsp_out.hdr.src = node_t'(cfg.cluster_id);
    rsp_out.hdr.dst = HOME_NODE;
    rsp_out.hdr.addr = addr_q[rsp_pick];
    rsp_out.hdr.tag = rtag_q[rsp_pick];
    rsp_out.hdr.seq = seq_q[rsp_pick];
  end

  assign rsp_out.valid = rsp_any;
  assign rsp_out.data = '0;
  assign rsp_out.poison = 1'b0;
  assign rsp_fire = rsp_out.valid && rsp_out.ready;

  // recalls: one snoop port a core, each holding its offer until taken
  logic [NUM_CORES-1:0] snp_fire;
  fwd_idx_t snp_f[NUM_CORES];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_snp
    logic [NUM_FWD-1:0] want;
    logic [FWD_W-1:0] pick;
    logic any;

    always_comb begin
      for (int f = 0; f < NUM_FWD; f++) want[f] = (st_q[f] == F_SNOOP) && snp_todo_q[f][c];
    end

    bd_rr_arb #(
        .N(NUM_FWD),
        .HOLD(1'b1)
    ) u_snp_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(want),
        .advance(snp_fire[c]),
        // verilator lint_off PINCONNECTEMPTY
        // the index is enough, the one-hot grant is not used
        .gnt(),
        // verilator lint_on PINCONNECTEMPTY
        .gnt_idx(pick),
        .gnt_valid(any)
    );

    assign snp_f[c] = FWD_W'(pick);
    assign snp_valid[c] = any;
    assign snp_fire[c] = any && snp_ready[c];

    always_comb begin
      snp_msg[c].core = CORE_W'(c);
      snp_msg[c].op   = snp_op_q[pick];
      snp_msg[c].addr = addr_q[pick];
      snp_msg[c].tag  = {1'b1, (SNP_TAG_W - 1 - FWD_W)'(0), FWD_W'(pick)};
    end
  end

  // write-back buffer reads, one at a time
  logic [NUM_FWD-1:0] wbb_vec;
  fwd_idx_t wbb_pick;
  logic wbb_busy_q;
  fwd_idx_t wbb_f_q;
  logic wbb_issue;

  always_comb begin
    wbb_pick = '0;
    for (int f = NUM_FWD - 1; f >= 0; f--) begin
      wbb_vec[f] = (st_q[f] == F_WBB);
      if (wbb_vec[f]) wbb_pick = FWD_W'(f);
    end
  end

  assign wbb_issue   = (wbb_vec != '0) && !wbb_busy_q && !wst_q;
  assign wbb_rd.req  = wbb_issue;
  assign wbb_rd.idx  = wbb_q[wbb_pick];
  assign wbb_rd.addr = addr_q[wbb_pick];

  // error reports: intake, snoop responses, then illegal forwards
  logic [NUM_FWD-1:0] illegal_vec;
  fwd_idx_t illegal_pick;
  logic illegal_report;

  always_comb begin
    illegal_pick = '0;
    for (int f = NUM_FWD - 1; f >= 0; f--) begin
      illegal_vec[f] = (st_q[f] == F_ILLEGAL);
      if (illegal_vec[f]) illegal_pick = FWD_W'(f);
    end
  end

  assign illegal_report = !err_in_q && !err_srsp_q && (illegal_vec != '0);

  always_comb begin
    err.valid = err_in_q || err_srsp_q || (illegal_vec != '0);
    if (err_in_q) err.rec = err_in_rec_q;
    else if (err_srsp_q) err.rec = err_srsp_rec_q;
    else begin
      err.rec = '0;
      err.rec.syndrome = SYN_FWD_ILLEGAL;
      err.rec.source = ERR_SRC_FWD;
      err.rec.msg_type = type_q[illegal_pick];
      err.rec.src_node = HOME_NODE;
      err.rec.core = '0;
      err.rec.addr = addr_q[illegal_pick];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_in_q <= 1'b0;
      err_in_rec_q <= '0;
      err_srsp_q <= 1'b0;
      err_srsp_rec_q <= '0;
    end else begin
      if (err_in_q) err_in_q <= 1'b0;
      else if (err_srsp_q) err_srsp_q <= 1'b0;
      if (in_bad) begin
        err_in_q <= 1'b1;
        err_in_rec_q.syndrome <= seq_syn;
        err_in_rec_q.source <= ERR_SRC_FWD;
        err_in_rec_q.msg_type <= fwd_in.hdr.msg_type;
        err_in_rec_q.src_node <= fwd_in.hdr.src;
        err_in_rec_q.core <= '0;
        err_in_rec_q.addr <= fwd_in.hdr.addr;
      end
      if (srsp_take && !srsp_ok) begin
        err_srsp_q <= 1'b1;
        err_srsp_rec_q.syndrome <= SYN_SNP_NOT_PENDING;
        err_srsp_rec_q.source <= ERR_SRC_FWD;
        err_srsp_rec_q.msg_type <= 5'(srsp_cur.op);
        err_srsp_rec_q.src_node <= '0;
        err_srsp_rec_q.core <= srsp_pick;
        err_srsp_rec_q.addr <= srsp_cur.addr;
      end
    end
  end

  // datapath registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      off_valid_q <= 1'b0;
      off_fill_q <= 1'b0;
      off_f_q <= '0;
      off_done_q <= 1'b0;
      off_data_q <= '0;
      off_poison_q <= 1'b0;
      dq_valid_q <= 1'b0;
      dq_fill_q <= 1'b0;
      dq_f_q <= '0;
      dq_data_q <= '0;
      dq_poison_q <= 1'b0;
      stg_q <= '0;
      stg_poison_q <= '0;
      stg_dirty_q <= '0;
      wst_q <= 1'b0;
      wst_fwd_q <= '0;
      wst_data_q <= '0;
      wst_poison_q <= 1'b0;
      wbb_busy_q <= 1'b0;
      wbb_f_q <= '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        stg_fwd_q[b]  <= '0;
        stg_data_q[b] <= '0;
      end
    end else begin
      // offer slot
      if (off_load) begin
        off_valid_q <= 1'b1;
        off_fill_q <= 1'b1;
        off_f_q <= FWD_W'(offer_pick);
        off_done_q <= (st_q[offer_pick] == F_DONE);
      end else if (off_fill_q) begin
        off_fill_q   <= 1'b0;
        off_data_q   <= store_rdata[LINE_W-1:0];
        off_poison_q <= store_rdata[LINE_W];
      end else if (off_fire) off_valid_q <= 1'b0;

      // answer register
      if (dat_load) begin
        dq_valid_q <= 1'b1;
        dq_fill_q <= 1'b1;
        dq_f_q <= FWD_W'(dat_pick);
      end else if (dq_fill_q) begin
        dq_fill_q   <= 1'b0;
        dq_data_q   <= store_rdata[LINE_W-1:0];
        dq_poison_q <= store_rdata[LINE_W];
      end else if (dat_fire && !(need_data_q[dq_f_q] && need_shwb_q[dq_f_q])) dq_valid_q <= 1'b0;

      // staging
      if (wst_write) wst_q <= 1'b0;
      else if (stg_write) stg_q[stg_bank] <= 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (fd_valid[b]) begin
          stg_q[b] <= 1'b1;
          stg_fwd_q[b] <= fd_fwd[b];
          stg_data_q[b] <= fd_data[b];
          stg_poison_q[b] <= fd_poison[b];
          stg_dirty_q[b] <= fd_dirty[b];
        end
      end
      if (wbb_issue) begin
        wbb_busy_q <= 1'b1;
        wbb_f_q <= wbb_pick;
      end
      if (wbb_rd.rsp_valid && wbb_busy_q) begin
        wbb_busy_q <= 1'b0;
        wst_q <= wbb_rd.hit;
        wst_fwd_q <= wbb_f_q;
        wst_data_q <= wbb_rd.data;
        wst_poison_q <= wbb_rd.poison;
      end
    end
  end

  // bank bookkeeping: one pass of ours in a bank, and its data, at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_busy_q <= '0;
      bank_data_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_valid[b] && ev[b].kind == EVT_FWD_RESULT) begin
          bank_busy_q[b] <= 1'b0;
          bank_data_q[b] <= (ev[b].fwd_result == FWDR_DATA) && (type_q[ev[b].fwd] != MSG_INV);
        end
        if (fd_valid[b]) bank_data_q[b] <= 1'b0;
      end
      if (off_fire) bank_busy_q[off_bank] <= 1'b1;
    end
  end

  // entries
  always_comb begin
    for (int f = 0; f < NUM_FWD; f++) begin
      answered[f] = ((st_q[f] == F_SEND) && !need_data_q[f] && !need_shwb_q[f] && !need_rsp_q[f]) ||
          (illegal_report && illegal_pick == FWD_W'(f));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FWD; f++) begin
        st_q[f] <= F_IDLE;
        type_q[f] <= MSG_NONE;
        addr_q[f] <= '0;
        rtag_q[f] <= '0;
        seq_q[f] <= '0;
        snp_op_q[f] <= SNP_SHARED;
        snp_todo_q[f] <= '0;
        snp_pend_q[f] <= '0;
        recall_cores_q[f] <= '0;
        recall_way_q[f] <= '0;
        wbb_q[f] <= '0;
        rsp_type_q[f] <= MSG_NONE;
      end
      recalling_q <= '0;
      woken_q <= '0;
      rc_data_q <= '0;
      ans_ok_q <= '0;
      ans_dirty_q <= '0;
      need_data_q <= '0;
      need_shwb_q <= '0;
      need_rsp_q <= '0;
    end else begin
      // wake-ups from the line's wait list
      for (int f = 0; f < NUM_FWD; f++) begin
        if (wake.fwd_wake[f] && (st_q[f] == F_RES || st_q[f] == F_WAKE)) woken_q[f] <= 1'b1;
        if (st_q[f] == F_WAKE && woken_q[f]) begin
          st_q[f] <= F_PASS;
          woken_q[f] <= 1'b0;
        end
      end

      // snoops out, responses in
      for (int c = 0; c < NUM_CORES; c++) begin
        if (snp_fire[c]) begin
          snp_todo_q[snp_f[c]][c] <= 1'b0;
          snp_pend_q[snp_f[c]][c] <= 1'b1;
        end
      end
      if (srsp_take && srsp_ok) begin
        snp_pend_q[srsp_f][srsp_pick] <= 1'b0;
        if (srsp_cur.op == SRSP_SNPACKDATA) rc_data_q[srsp_f] <= 1'b1;
      end
      for (int f = 0; f < NUM_FWD; f++) begin
        if (st_q[f] == F_SNOOP && snp_todo_q[f] == '0 && snp_pend_q[f] == '0) st_q[f] <= F_DONE;
      end

      // pass taken by the bank
      if (off_load) st_q[offer_pick] <= F_OFFER;
      if (off_fire) st_q[off_f_q] <= F_RES;

      // bank results
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_valid[b] && ev[b].kind == EVT_FWD_RESULT && st_q[ev[b].fwd] == F_RES) begin
          recalling_q[ev[b].fwd] <= 1'b0;
          if (ev[b].fwd_result != FWDR_WAIT) woken_q[ev[b].fwd] <= 1'b0;
          case (ev[b].fwd_result)
            FWDR_NOT_HELD: begin
              st_q[ev[b].fwd] <= F_SEND;
              need_rsp_q[ev[b].fwd] <= 1'b1;
              rsp_type_q[ev[b].fwd] <= (type_q[ev[b].fwd] == MSG_INV) ? MSG_INVACK : MSG_NACKSD;
            end
            FWDR_WAIT: st_q[ev[b].fwd] <= F_WAKE;
            FWDR_RECALL: begin
              st_q[ev[b].fwd] <= F_SNOOP;
              recalling_q[ev[b].fwd] <= 1'b1;
              snp_op_q[ev[b].fwd] <= ev[b].snp_op;
              snp_todo_q[ev[b].fwd] <= ev[b].cores;
              snp_pend_q[ev[b].fwd] <= '0;
              recall_cores_q[ev[b].fwd] <= ev[b].cores;
              recall_way_q[ev[b].fwd] <= ev[b].way;
              rc_data_q[ev[b].fwd] <= 1'b0;
            end
            FWDR_DATA: begin
              if (type_q[ev[b].fwd] == MSG_INV) begin
                st_q[ev[b].fwd] <= F_SEND;
                need_rsp_q[ev[b].fwd] <= 1'b1;
                rsp_type_q[ev[b].fwd] <= MSG_INVACK;
              end else st_q[ev[b].fwd] <= F_DATA;
            end
            FWDR_WBB: begin
              st_q[ev[b].fwd]  <= F_WBB;
              wbb_q[ev[b].fwd] <= ev[b].wbb;
            end
            default:   st_q[ev[b].fwd] <= F_ILLEGAL;
          endcase
        end
      end

      // write-back buffer read
      if (wbb_issue) st_q[wbb_pick] <= F_WBB_WAIT;

      // A miss means the entry was retired, and maybe reused, after the bank's lookup. The
      // forward is offered again, and the bank finds the line gone (the home has the PutM) or
      // in the buffer under another entry.
      if (wbb_rd.rsp_valid && wbb_busy_q && !wbb_rd.hit) st_q[wbb_f_q] <= F_PASS;

      // answer lines land in the store
      if (wst_write) begin
        ans_ok_q[wst_fwd_q] <= 1'b1;
        ans_dirty_q[wst_fwd_q] <= 1'b1;
        st_q[wst_fwd_q] <= F_DATA;
      end else if (stg_write) begin
        ans_ok_q[stg_fwd_q[stg_bank]] <= 1'b1;
        ans_dirty_q[stg_fwd_q[stg_bank]] <= stg_dirty_q[stg_bank];
      end

      // data in hand: choose the answers
      for (int f = 0; f < NUM_FWD; f++) begin
        if (st_q[f] == F_DATA && ans_ok_q[f]) begin
          st_q[f] <= F_SEND;
          ans_ok_q[f] <= 1'b0;
          need_data_q[f] <= 1'b1;
          if (type_q[f] == MSG_FWDGETS) begin
            need_shwb_q[f] <= ans_dirty_q[f];
            need_rsp_q[f]  <= !ans_dirty_q[f];
            rsp_type_q[f]  <= MSG_SHACK;
          end else begin
            need_shwb_q[f] <= 1'b0;
            need_rsp_q[f]  <= 1'b1;
            rsp_type_q[f]  <= MSG_FWDACK;
          end
        end
      end

      // answers leave
      if (dat_fire) begin
        if (need_data_q[dq_f_q]) need_data_q[dq_f_q] <= 1'b0;
        else need_shwb_q[dq_f_q] <= 1'b0;
      end
      if (rsp_fire) need_rsp_q[rsp_pick] <= 1'b0;

      // done, and the illegal ones after their report
      for (int f = 0; f < NUM_FWD; f++) begin
        if (answered[f]) begin
          st_q[f] <= F_IDLE;
          ans_ok_q[f] <= 1'b0;
          rc_data_q[f] <= 1'b0;
        end
      end

      // a new forward
      if (in_take) begin
        st_q[free_idx] <= F_PASS;
        type_q[free_idx] <= fwd_in.hdr.msg_type;
        addr_q[free_idx] <= fwd_in.hdr.addr;
        rtag_q[free_idx] <= fwd_in.hdr.tag;
        seq_q[free_idx] <= fwd_in.hdr.seq;
        recalling_q[free_idx] <= 1'b0;
        woken_q[free_idx] <= 1'b0;
        rc_data_q[free_idx] <= 1'b0;
        ans_ok_q[free_idx] <= 1'b0;
        need_data_q[free_idx] <= 1'b0;
        need_shwb_q[free_idx] <= 1'b0;
        need_rsp_q[free_idx] <= 1'b0;
      end
    end
  end

endmodule
