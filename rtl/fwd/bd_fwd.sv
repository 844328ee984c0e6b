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
  wbb_idx_t wbb_q[NUM_FWD];
  msg_type_e rsp_type_q[NUM_FWD];
  logic [NUM_FWD-1:0] woken_q;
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

  bd_fwd_intake_if intake_link ();
  bd_fwd_recall_if recall_link ();
  bd_fwd_answer_if answer_link ();

  // intake and the sequence window
  logic [NUM_FWD-1:0] free_vec;
  logic in_take;
  fwd_idx_t free_idx;
  logic [NUM_FWD-1:0] answered;

  always_comb begin
    for (int f = 0; f < NUM_FWD; f++) free_vec[f] = (st_q[f] == F_IDLE);
  end

  assign intake_link.idle = free_vec;
  assign intake_link.answered = answered;
  assign intake_link.answer_seq = seq_q;
  assign in_take = intake_link.take;
  assign free_idx = intake_link.take_idx;

  bd_fwd_intake u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .fwd_in(fwd_in),
      .ent(intake_link.intake)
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

  // snoops and recalls
  logic [NUM_FWD-1:0] res_sel[NUM_BANKS];
  logic [NUM_BANKS-1:0] res_valid;
  logic [NUM_BANKS-1:0] res_inv;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int f = 0; f < NUM_FWD; f++)
      res_sel[b][f] = ev_valid[b] && ev[b].kind == EVT_FWD_RESULT && ev[b].fwd == FWD_W'(f);
      res_valid[b] = 1'b0;
      res_inv[b]   = 1'b0;
      for (int f = 0; f < NUM_FWD; f++) begin
        res_valid[b] = res_valid[b] | (res_sel[b][f] & (st_q[f] == F_RES));
        res_inv[b]   = res_inv[b] | (res_sel[b][f] & (type_q[f] == MSG_INV));
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FWD; f++) recall_link.snooping[f] = (st_q[f] == F_SNOOP);
  end

  assign recall_link.addr = addr_q;
  assign recall_link.res_valid = res_valid;
  assign recall_link.res = ev;
  assign recall_link.take = in_take;
  assign recall_link.take_idx = free_idx;
  assign recall_link.answered = answered;
  assign recall_link.port_free = !wst_q && (stg_q == '0);

  bd_fwd_recall u_recall (
      .clk(clk),
      .rst_n(rst_n),
      .ent(recall_link.recall),
      .snp_valid(snp_valid),
      .snp_ready(snp_ready),
      .snp_msg(snp_msg),
      .srsp_valid(srsp_valid),
      .srsp_msg(srsp_msg),
      .srsp_ready(srsp_ready),
      .lk_addr(lk_addr),
      .lk_hit(lk_hit),
      .lk_owner(lk_owner),
      .lk_ways(lk_ways)
  );

  always_comb begin
    store_we = wst_write || stg_write || recall_link.write;
    if (wst_write) begin
      store_waddr = wst_fwd_q;
      store_wdata = {wst_poison_q, wst_data_q};
    end else if (stg_write) begin
      store_waddr = stg_fwd_q[stg_bank];
      store_wdata = {stg_poison_q[stg_bank], stg_data_q[stg_bank]};
    end else begin
      store_waddr = recall_link.write_idx;
      store_wdata = {recall_link.write_poison, recall_link.write_data};
    end
  end

  // pass offers, one at a time, the line loaded from the store a cycle before
  logic [NUM_BANKS-1:0] bank_busy_q;
  logic [NUM_BANKS-1:0] bank_data_q;
  logic [NUM_BANKS-1:0] bank_open;
  logic [NUM_BANKS-1:0] bank_want;
  logic [FWD_W-1:0] bank_pick[NUM_BANKS];
  logic [NUM_FWD-1:0] bank_gnt[NUM_BANKS];
  logic [NUM_BANKS-1:0] offer_gnt;
  logic [NUM_FWD-1:0] offer_sel;
  logic offer_done;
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
        .gnt(bank_gnt[b]),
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
      .gnt(offer_gnt),
      .gnt_idx(offer_bank),
      .gnt_valid(offer_any)
  );

  assign offer_pick = bank_pick[offer_bank];

  always_comb begin
    offer_sel = '0;
    for (int b = 0; b < NUM_BANKS; b++)
    offer_sel = offer_sel | (bank_gnt[b] & {NUM_FWD{offer_gnt[b]}});
    offer_done = 1'b0;
    for (int f = 0; f < NUM_FWD; f++)
    offer_done = offer_done | (offer_sel[f] & (st_q[f] == F_DONE));
  end

  assign off_load = offer_any && !off_valid_q;
  assign off_bank = addr_bank(addr_q[off_f_q]);

  always_comb begin
    pass_out = '0;
    pass_out.kind = off_done_q ? PASS_FWDDONE : PASS_FWD;
    pass_out.addr = addr_q[off_f_q];
    pass_out.fwd = off_f_q;
    pass_out.fwd_type = type_q[off_f_q];
    pass_out.cores = off_done_q ? recall_link.cores[off_f_q] : '0;
    pass_out.has_data = off_done_q && recall_link.has_data[off_f_q];
    pass_out.dirty = off_done_q && recall_link.has_data[off_f_q];
    pass_out.poison = off_done_q && recall_link.has_data[off_f_q] && off_poison_q;
    pass_out.data = off_data_q;
  end

  always_comb begin
    pass_valid = '0;
    if (off_valid_q && !off_fill_q) pass_valid[off_bank] = 1'b1;
  end

  assign off_fire = off_valid_q && !off_fill_q && pass_ready[off_bank];

  // answers
  logic dat_fire;
  fwd_idx_t dq_f_q;
  logic rsp_fire;
  fwd_idx_t rsp_pick;

  always_comb begin
    for (int f = 0; f < NUM_FWD; f++) answer_link.sending[f] = (st_q[f] == F_SEND);
  end

  assign answer_link.need_data = need_data_q;
  assign answer_link.need_shwb = need_shwb_q;
  assign answer_link.need_rsp = need_rsp_q;
  assign answer_link.dirty = ans_dirty_q;
  assign answer_link.fwd_type = type_q;
  assign answer_link.rsp_type = rsp_type_q;
  assign answer_link.addr = addr_q;
  assign answer_link.rtag = rtag_q;
  assign answer_link.seq = seq_q;
  assign answer_link.offer_load = off_load;
  assign answer_link.store_rdata = store_rdata;
  assign dat_fire = answer_link.dat_fire;
  assign dq_f_q = answer_link.dat_idx;
  assign rsp_fire = answer_link.rsp_fire;
  assign rsp_pick = answer_link.rsp_idx;

  bd_fwd_answer u_answer (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .ent(answer_link.answer),
      .rsp_out(rsp_out),
      .dat_out(dat_out)
  );

  // the offer slot has the store's read port first
  assign store_re = off_load || answer_link.load;
  assign store_raddr = off_load ? FWD_W'(offer_pick) : answer_link.load_idx;

  // write-back buffer reads, one at a time, round-robin so a high entry is not starved
  logic [NUM_FWD-1:0] wbb_vec;
  logic [NUM_FWD-1:0] wbb_sel;
  logic [FWD_W-1:0] wbb_pick;
  logic wbb_any;
  wbb_idx_t wbb_idx;
  line_addr_t wbb_addr;
  logic wbb_busy_q;
  fwd_idx_t wbb_f_q;
  logic wbb_issue;

  always_comb begin
    for (int f = 0; f < NUM_FWD; f++) wbb_vec[f] = (st_q[f] == F_WBB);
  end

  bd_rr_arb #(
      .N(NUM_FWD)
  ) u_wbb_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(wbb_vec),
      .advance(wbb_issue),
      .gnt(wbb_sel),
      .gnt_idx(wbb_pick),
      .gnt_valid(wbb_any)
  );

  assign wbb_issue  = wbb_any && !wbb_busy_q && !wst_q;
  assign wbb_rd.req = wbb_issue;

  always_comb begin
    wbb_idx  = '0;
    wbb_addr = '0;
    for (int f = 0; f < NUM_FWD; f++) begin
      wbb_idx  = wbb_idx | (wbb_q[f] & {WBB_W{wbb_sel[f]}});
      wbb_addr = wbb_addr | (addr_q[f] & {LINE_ADDR_W{wbb_sel[f]}});
    end
  end

  assign wbb_rd.idx  = wbb_idx;
  assign wbb_rd.addr = wbb_addr;

  // error reports: intake, snoop responses, then illegal forwards
  logic [NUM_FWD-1:0] illegal_vec;
  logic [NUM_FWD-1:0] illegal_sel;
  logic [4:0] illegal_type;
  line_addr_t illegal_addr;
  logic illegal_report;

  always_comb begin
    for (int f = 0; f < NUM_FWD; f++) illegal_vec[f] = (st_q[f] == F_ILLEGAL);
  end

  assign illegal_sel = illegal_vec & (~illegal_vec + 1'b1);

  always_comb begin
    illegal_type = '0;
    illegal_addr = '0;
    for (int f = 0; f < NUM_FWD; f++) begin
      illegal_type = illegal_type | (type_q[f] & {5{illegal_sel[f]}});
      illegal_addr = illegal_addr | (addr_q[f] & {LINE_ADDR_W{illegal_sel[f]}});
    end
  end

  assign illegal_report = !intake_link.err_valid && !recall_link.err_valid && (illegal_vec != '0);
  assign recall_link.err_taken = recall_link.err_valid && !intake_link.err_valid;

  always_comb begin
    err.valid = intake_link.err_valid || recall_link.err_valid || (illegal_vec != '0);
    if (intake_link.err_valid) err.rec = intake_link.err_rec;
    else if (recall_link.err_valid) err.rec = recall_link.err_rec;
    else begin
      err.rec = '0;
      err.rec.syndrome = SYN_FWD_ILLEGAL;
      err.rec.source = ERR_SRC_FWD;
      err.rec.msg_type = illegal_type;
      err.rec.src_node = HOME_NODE;
      err.rec.core = '0;
      err.rec.addr = illegal_addr;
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
        off_done_q <= offer_done;
      end else if (off_fill_q) begin
        off_fill_q   <= 1'b0;
        off_data_q   <= store_rdata[LINE_W-1:0];
        off_poison_q <= store_rdata[LINE_W];
      end else if (off_fire) off_valid_q <= 1'b0;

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
        wbb_f_q <= FWD_W'(wbb_pick);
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
          bank_data_q[b] <= (ev[b].fwd_result == FWDR_DATA) && !res_inv[b];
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
          (illegal_report && illegal_sel[f]);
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
        wbb_q[f] <= '0;
        rsp_type_q[f] <= MSG_NONE;
      end
      woken_q <= '0;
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

      // every snoop answered
      for (int f = 0; f < NUM_FWD; f++) begin
        if (st_q[f] == F_SNOOP && recall_link.done[f]) st_q[f] <= F_DONE;
      end

      // pass taken by the bank
      if (off_load) st_q[offer_pick] <= F_OFFER;
      if (off_fire) st_q[off_f_q] <= F_RES;

      // bank results
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (res_valid[b]) begin
          if (ev[b].fwd_result != FWDR_WAIT) woken_q[ev[b].fwd] <= 1'b0;
          case (ev[b].fwd_result)
            FWDR_NOT_HELD: begin
              st_q[ev[b].fwd] <= F_SEND;
              need_rsp_q[ev[b].fwd] <= 1'b1;
              rsp_type_q[ev[b].fwd] <= res_inv[b] ? MSG_INVACK : MSG_NACKSD;
            end
            FWDR_WAIT:   st_q[ev[b].fwd] <= F_WAKE;
            FWDR_RECALL: st_q[ev[b].fwd] <= F_SNOOP;
            FWDR_DATA: begin
              if (res_inv[b]) begin
                st_q[ev[b].fwd] <= F_SEND;
                need_rsp_q[ev[b].fwd] <= 1'b1;
                rsp_type_q[ev[b].fwd] <= MSG_INVACK;
              end else st_q[ev[b].fwd] <= F_DATA;
            end
            FWDR_WBB: begin
              st_q[ev[b].fwd]  <= F_WBB;
              wbb_q[ev[b].fwd] <= ev[b].wbb;
            end
            default:     st_q[ev[b].fwd] <= F_ILLEGAL;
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
        end
      end

      // a new forward
      if (in_take) begin
        st_q[free_idx] <= F_PASS;
        type_q[free_idx] <= fwd_in.hdr.msg_type;
        addr_q[free_idx] <= fwd_in.hdr.addr;
        rtag_q[free_idx] <= fwd_in.hdr.tag;
        seq_q[free_idx] <= fwd_in.hdr.seq;
        woken_q[free_idx] <= 1'b0;
        ans_ok_q[free_idx] <= 1'b0;
        need_data_q[free_idx] <= 1'b0;
        need_shwb_q[free_idx] <= 1'b0;
        need_rsp_q[free_idx] <= 1'b0;
      end
    end
  end

endmodule
