module bd_rac
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bd_cfg_if.user cfg,
    bd_evt_if.listen evt[NUM_BANKS],
    bd_pass_if.src fill[NUM_BANKS],
    bd_fab_tx_if.src req_out,
    bd_fab_tx_if.src rsp_out,
    bd_fab_rx_if.dst rsp_in,
    bd_fab_rx_if.dst dat_in,
    bd_rsp_if.writer rsp,
    bd_wake_if.rac wake,
    bd_err_if.src err
);

  localparam int DELAY_W = $clog2(BACKOFF_CAP) + 1;
  localparam int BUF_W = LINE_W + 1;
  localparam int ERR_DEPTH = 4;
  localparam int ERR_PTR_W = $clog2(ERR_DEPTH);

  typedef enum logic [2:0] {
    R_IDLE,
    R_SEND,
    R_WAIT,
    R_BACKOFF,
    R_DATA,
    R_FILL
  } rac_state_e;

  // request side of each entry
  rac_state_e st_q[NUM_RAC];
  logic [GEN_W-1:0] gen_q[NUM_RAC];
  logic [ATTEMPT_W-1:0] attempt_q[NUM_RAC];
  logic [NUM_RAC-1:0] esc_q;
  line_addr_t addr_q[NUM_RAC];
  msg_type_e type_q[NUM_RAC];
  way_t way_q[NUM_RAC];
  logic [NUM_RAC-1:0] victim_out_q;
  grant_e grant_q[NUM_RAC];
  logic [NUM_RAC-1:0] has_data_q;
  logic [DELAY_W-1:0] backoff_q[NUM_RAC];

  // merged readers, a list threaded through the tracker index
  logic [NUM_RAC-1:0] live_any_q;
  trk_idx_t live_head_q[NUM_RAC];
  trk_idx_t live_tail_q[NUM_RAC];
  core_vec_t live_cores_q[NUM_RAC];
  trk_idx_t next_q[NUM_TRK];

  // a fill that has left keeps its tag for the Unblock and its readers
  logic [NUM_RAC-1:0] fin_active_q;
  logic [NUM_RAC-1:0] fin_wait_q;
  logic [NUM_RAC-1:0] unblock_q;
  line_addr_t fin_addr_q[NUM_RAC];
  logic [GEN_W-1:0] fin_gen_q[NUM_RAC];
  logic [ATTEMPT_W-1:0] fin_attempt_q[NUM_RAC];
  logic [NUM_RAC-1:0] fin_esc_q;
  logic [NUM_RAC-1:0] fin_poison_q;
  logic [NUM_RAC-1:0] serve_any_q;
  trk_idx_t serve_head_q[NUM_RAC];
  trk_idx_t serve_tail_q[NUM_RAC];

  // bank events
  logic ev_valid[NUM_BANKS];
  bank_evt_t ev[NUM_BANKS];
  logic fill_ready[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_evt
    assign ev_valid[b] = evt[b].valid;
    assign ev[b] = evt[b].evt;
    assign fill_ready[b] = fill[b].ready;
  end

  logic [NUM_BANKS-1:0] ev_miss;
  logic [NUM_BANKS-1:0] ev_merge;
  logic [NUM_BANKS-1:0] ev_evict;
  logic [NUM_BANKS-1:0] ev_filled;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      ev_miss[b]   = ev_valid[b] && (ev[b].kind == EVT_MISS);
      ev_merge[b]  = ev_valid[b] && (ev[b].kind == EVT_MERGE);
      ev_evict[b]  = ev_valid[b] && (ev[b].kind == EVT_EVICT_DONE);
      ev_filled[b] = ev_valid[b] && (ev[b].kind == EVT_FILL_DONE);
    end
  end

  function automatic req_tag_t make_tag(input cluster_t cluster, input epoch_t epoch,
                                        input rac_idx_t entry, input logic [GEN_W-1:0] gen,
                                        input logic [ATTEMPT_W-1:0] attempt, input logic escalated);
    make_tag.cluster = cluster;
    make_tag.epoch = epoch;
    make_tag.entry = entry;
    make_tag.gen = gen;
    make_tag.attempt = attempt;
    make_tag.escalated = escalated;
  endfunction

  function automatic fab_hdr_t home_hdr(input msg_type_e msg_type, input cluster_t cluster,
                                        input line_addr_t addr, input req_tag_t tag);
    home_hdr = '0;
    home_hdr.msg_type = msg_type;
    home_hdr.src = node_t'(cluster);
    home_hdr.dst = HOME_NODE;
    home_hdr.addr = addr;
    home_hdr.tag = tag;
  endfunction

  function automatic core_req_op_e owner_op(input msg_type_e msg_type);
    case (msg_type)
      MSG_GETS: owner_op = REQ_RDS;
      MSG_UPG:  owner_op = REQ_UPG;
      default:  owner_op = REQ_RDX;
    endcase
  endfunction

  function automatic logic grant_fits(input msg_type_e msg_type, input grant_e grant);
    if (msg_type == MSG_GETS) grant_fits = (grant == GRANT_S) || (grant == GRANT_E);
    else grant_fits = (grant == GRANT_E) || (grant == GRANT_M);
  endfunction

  // answer checks, data port
  rac_idx_t dat_r;
  logic dat_live;
  logic dat_take;
  syndrome_e dat_syn;

  assign dat_r = dat_in.hdr.tag.entry;
  assign dat_live = (st_q[dat_r] != R_IDLE);

  always_comb begin
    logic [GEN_W-1:0] ref_gen;
    logic [ATTEMPT_W-1:0] ref_attempt;
    line_addr_t ref_addr;
    ref_gen = dat_live ? gen_q[dat_r] : fin_gen_q[dat_r];
    ref_attempt = dat_live ? attempt_q[dat_r] : fin_attempt_q[dat_r];
    ref_addr = dat_live ? addr_q[dat_r] : fin_addr_q[dat_r];
    if (!dat_live && !fin_active_q[dat_r]) dat_syn = SYN_NO_ENTRY;
    else if (dat_in.hdr.tag.gen != ref_gen || dat_in.hdr.tag.attempt != ref_attempt)
      dat_syn = SYN_STALE_TAG;
    else if (dat_in.hdr.addr != ref_addr) dat_syn = SYN_ADDR_MISMATCH;
    else if (st_q[dat_r] != R_WAIT || dat_in.hdr.msg_type != MSG_DATA) dat_syn = SYN_UNEXPECTED;
    else if (!grant_fits(type_q[dat_r], dat_in.hdr.grant)) dat_syn = SYN_UNEXPECTED;
    else dat_syn = SYN_NONE;
  end

  assign dat_take = dat_in.valid && (dat_syn == SYN_NONE);
  assign dat_in.ready = 1'b1;

  // answer checks, response port
  rac_idx_t rsp_r;
  logic rsp_live;
  logic rsp_nack;
  logic rsp_grant;
  syndrome_e rsp_syn;

  assign rsp_r = rsp_in.hdr.tag.entry;
  assign rsp_live = (st_q[rsp_r] != R_IDLE);

  always_comb begin
    logic [GEN_W-1:0] ref_gen;
    logic [ATTEMPT_W-1:0] ref_attempt;
    line_addr_t ref_addr;
    ref_gen = rsp_live ? gen_q[rsp_r] : fin_gen_q[rsp_r];
    ref_attempt = rsp_live ? attempt_q[rsp_r] : fin_attempt_q[rsp_r];
    ref_addr = rsp_live ? addr_q[rsp_r] : fin_addr_q[rsp_r];
    if (!rsp_live && !fin_active_q[rsp_r]) rsp_syn = SYN_NO_ENTRY;
    else if (rsp_in.hdr.tag.gen != ref_gen || rsp_in.hdr.tag.attempt != ref_attempt)
      rsp_syn = SYN_STALE_TAG;
    else if (rsp_in.hdr.addr != ref_addr) rsp_syn = SYN_ADDR_MISMATCH;
    else if (st_q[rsp_r] != R_WAIT || (dat_take && dat_r == rsp_r)) rsp_syn = SYN_UNEXPECTED;
    else if (rsp_in.hdr.msg_type == MSG_NACK) rsp_syn = SYN_NONE;
    else if (rsp_in.hdr.msg_type == MSG_GRANTX && type_q[rsp_r] == MSG_UPG) rsp_syn = SYN_NONE;
    else rsp_syn = SYN_UNEXPECTED;
  end

  assign rsp_nack = rsp_in.valid && (rsp_syn == SYN_NONE) && (rsp_in.hdr.msg_type == MSG_NACK);
  assign rsp_grant = rsp_in.valid && (rsp_syn == SYN_NONE) && (rsp_in.hdr.msg_type == MSG_GRANTX);
  assign rsp_in.ready = 1'b1;

  // retry delay
  logic [ATTEMPT_W-1:0] retry_attempt;
  logic retry_esc;
  logic [DELAY_W-1:0] retry_delay;

  assign retry_attempt = attempt_q[rsp_r] + 1'b1;
  assign retry_esc = esc_q[rsp_r] || (retry_attempt >= cfg.esc_threshold);

  bd_rac_backoff u_backoff (
      .clk(clk),
      .rst_n(rst_n),
      .seed(cfg.cluster_id),
      .base(cfg.backoff_base),
      .attempt(retry_attempt),
      .escalated(retry_esc),
      .delay(retry_delay)
  );

  // request port: a held offer, then older entries, then a miss straight from its event
  logic [NUM_RAC-1:0] send_vec;
  logic [RAC_W-1:0] send_pick;
  logic send_any;
  logic req_hold_q;
  rac_idx_t req_hold_r_q;
  logic direct_valid;
  logic [BANK_W-1:0] direct_bank;
  rac_idx_t direct_r;
  logic from_direct;
  rac_idx_t req_r;
  logic req_fire;

  always_comb begin
    for (int r = 0; r < NUM_RAC; r++) send_vec[r] = (st_q[r] == R_SEND) && !fin_active_q[r];
  end

  bd_rr_arb #(
      .N(NUM_RAC)
  ) u_send_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(send_vec),
      .advance(req_fire && !req_hold_q && !from_direct),
      // verilator lint_off PINCONNECTEMPTY
      // the index is enough, the one-hot grant is not used
      .gnt(),
      // verilator lint_on PINCONNECTEMPTY
      .gnt_idx(send_pick),
      .gnt_valid(send_any)
  );

  always_comb begin
    direct_valid = 1'b0;
    direct_bank  = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (ev_miss[b] && !fin_active_q[ev[b].trk]) begin
        direct_valid = 1'b1;
        direct_bank  = BANK_W'(b);
      end
    end
  end

  assign direct_r = ev[direct_bank].trk;
  assign from_direct = !req_hold_q && !send_any && direct_valid;

  always_comb begin
    req_r = req_hold_q ? req_hold_r_q : send_pick;
    req_out.valid = req_hold_q || send_any || direct_valid;
    req_out.hdr = home_hdr(
      type_q[req_r],
      cfg.cluster_id,
      addr_q[req_r],
      make_tag(
        cfg.cluster_id, cfg.epoch, req_r, gen_q[req_r], attempt_q[req_r], esc_q[req_r])
    );
    if (from_direct) begin
      req_r = direct_r;
      req_out.hdr = home_hdr(
        ev[direct_bank].msg_type,
        cfg.cluster_id,
        ev[direct_bank].addr,
        make_tag(
          cfg.cluster_id, cfg.epoch, direct_r, gen_q[direct_r] + 1'b1, '0, cfg.esc_threshold == '0)
      );
    end
  end

  assign req_out.data = '0;
  assign req_out.poison = 1'b0;
  assign req_fire = req_out.valid && req_out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_hold_q   <= 1'b0;
      req_hold_r_q <= '0;
    end else begin
      req_hold_q   <= req_out.valid && !req_out.ready;
      req_hold_r_q <= req_r;
    end
  end

  // fill engine, stage A: reserve a response line and read the buffer
  logic [NUM_RAC-1:0] own_vec;
  logic [NUM_RAC-1:0] serve_vec;
  logic [RAC_W-1:0] own_pick;
  logic [RAC_W-1:0] serve_pick;
  logic own_any;
  logic serve_any;
  logic prefer_serve_q;
  logic a_serve;
  logic a_valid;
  rac_idx_t a_r;
  trk_idx_t a_trk;
  logic a_try;
  logic a_go;
  logic a_direct;
  logic a_direct_go;

  logic b_valid_q;
  logic b_owner_q;
  rac_idx_t b_r_q;
  trk_idx_t b_trk_q;
  logic [RSP_SLOT_W-1:0] b_slot_q;
  logic b_direct_q;
  logic [BUF_W-1:0] b_line_q;
  logic b_fill_fire;
  logic b_free;

  always_comb begin
    for (int r = 0; r < NUM_RAC; r++) begin
      own_vec[r]   = (st_q[r] == R_DATA) && victim_out_q[r];
      serve_vec[r] = serve_any_q[r];
    end
  end

  bd_rr_arb #(
      .N(NUM_RAC)
  ) u_own_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(own_vec),
      .advance(a_try && !a_serve),
      // verilator lint_off PINCONNECTEMPTY
      // the index is enough, the one-hot grant is not used
      .gnt(),
      // verilator lint_on PINCONNECTEMPTY
      .gnt_idx(own_pick),
      .gnt_valid(own_any)
  );

  bd_rr_arb #(
      .N(NUM_RAC)
  ) u_serve_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(serve_vec),
      .advance(a_try && a_serve),
      // verilator lint_off PINCONNECTEMPTY
      // the index is enough, the one-hot grant is not used
      .gnt(),
      // verilator lint_on PINCONNECTEMPTY
      .gnt_idx(serve_pick),
      .gnt_valid(serve_any)
  );

  assign a_serve = serve_any && (prefer_serve_q || !own_any);
  assign a_valid = own_any || serve_any;
  assign a_r = a_serve ? serve_pick : own_pick;
  assign a_trk = a_serve ? serve_head_q[a_r] : trk_idx_t'(a_r);
  assign b_free = !b_valid_q || !b_owner_q || b_fill_fire;
  assign a_try = a_valid && b_free;
  assign a_go = a_try && rsp.rsv_grant;

  // With the engine idle and the victim out, an owner's data goes from the
  // port into stage B in the cycle it arrives, so the buffer read is skipped.
  // A GetS is left out because a reader can still merge in the next cycle and
  // must be in the fill pass.
  assign a_direct = dat_take && victim_out_q[dat_r] && (type_q[dat_r] != MSG_GETS) && !a_valid &&
      !(b_valid_q && b_owner_q);
  assign a_direct_go = a_direct && rsp.rsv_grant;

  assign rsp.rsv_valid = a_try || a_direct;
  assign rsp.rsv_core = a_direct ? dat_r[RAC_W-1-:CORE_W] : a_trk[TRK_W-1-:CORE_W];
  assign rsp.cancel_valid = 1'b0;
  assign rsp.cancel_core = '0;
  assign rsp.cancel_slot = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) prefer_serve_q <= 1'b0;
    else if (a_try) prefer_serve_q <= !prefer_serve_q;
  end

  // line buffers
  logic [BUF_W-1:0] buf_rdata;
  line_t buf_data;
  logic buf_poison;

  bd_ram_1r1w #(
      .DEPTH(NUM_RAC),
      .WIDTH(BUF_W)
  ) u_buf (
      .clk  (clk),
      .ren  (a_go),
      .raddr(a_r),
      .rdata(buf_rdata),
      .wen  (dat_take),
      .waddr(dat_r),
      .wdata({dat_in.poison, dat_in.data})
  );

  assign buf_data   = b_direct_q ? b_line_q[LINE_W-1:0] : buf_rdata[LINE_W-1:0];
  assign buf_poison = b_direct_q ? b_line_q[LINE_W] : buf_rdata[LINE_W];

  // merges seen in this cycle, so a fill offered now carries them
  logic [NUM_RAC-1:0] merge_hit;
  trk_idx_t merge_trk[NUM_RAC];

  always_comb begin
    merge_hit = '0;
    for (int r = 0; r < NUM_RAC; r++) merge_trk[r] = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (ev_merge[b]) begin
        merge_hit[ev[b].owner] = 1'b1;
        merge_trk[ev[b].owner] = ev[b].trk;
      end
    end
  end

  // fill engine, stage B: the owner's line goes with the fill pass, readers follow
  bank_t b_bank;
  core_vec_t b_cores;
  logic b_single;
  pass_t b_pass;
  logic b_write;
  rsp_line_t b_line;

  assign b_bank   = addr_bank(addr_q[b_r_q]);
  assign b_single = !live_any_q[b_r_q] && !merge_hit[b_r_q];

  always_comb begin
    b_cores = live_cores_q[b_r_q];
    b_cores[b_r_q[RAC_W-1-:CORE_W]] = 1'b1;
    if (merge_hit[b_r_q]) b_cores[merge_trk[b_r_q][TRK_W-1-:CORE_W]] = 1'b1;
  end

  always_comb begin
    b_pass = '0;
    b_pass.kind = PASS_FILL;
    b_pass.addr = addr_q[b_r_q];
    b_pass.trk = trk_idx_t'(b_r_q);
    b_pass.op = owner_op(type_q[b_r_q]);
    b_pass.rac = b_r_q;
    b_pass.fwd_type = MSG_NONE;
    b_pass.way = way_q[b_r_q];
    b_pass.grant = grant_q[b_r_q];
    b_pass.cores = b_cores;
    b_pass.has_data = has_data_q[b_r_q];
    b_pass.poison = has_data_q[b_r_q] && buf_poison;
    b_pass.data = buf_data;
  end

  logic [NUM_BANKS-1:0] fill_valid;

  always_comb begin
    fill_valid = '0;
    if (b_valid_q && b_owner_q) fill_valid[b_bank] = 1'b1;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_fill
    assign fill[b].valid = fill_valid[b];
    assign fill[b].pass  = b_pass;
  end

  assign b_fill_fire = b_valid_q && b_owner_q && fill_ready[b_bank];
  assign b_write = b_fill_fire || (b_valid_q && !b_owner_q);

  always_comb begin
    b_line = '0;
    b_line.data = buf_data;
    if (b_owner_q) begin
      b_line.op = fill_rsp_op(owner_op(type_q[b_r_q]), grant_q[b_r_q], has_data_q[b_r_q], b_single);
      b_line.addr = addr_q[b_r_q];
      b_line.poison = {BEATS{has_data_q[b_r_q] && buf_poison}};
    end else begin
      b_line.op = RSP_DATAS;
      b_line.addr = fin_addr_q[b_r_q];
      b_line.poison = {BEATS{fin_poison_q[b_r_q]}};
    end
    b_line.id = b_trk_q[TXN_ID_W-1:0];
  end

  assign rsp.wr_valid = b_write;
  assign rsp.wr_core  = b_trk_q[TRK_W-1-:CORE_W];
  assign rsp.wr_slot  = b_slot_q;
  assign rsp.wr_line  = b_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_owner_q <= 1'b0;
      b_r_q <= '0;
      b_trk_q <= '0;
      b_slot_q <= '0;
    end else if (b_free) begin
      b_valid_q <= a_go || a_direct_go;
      b_owner_q <= !a_serve || a_direct_go;
      b_r_q <= a_direct_go ? dat_r : a_r;
      b_trk_q <= a_direct_go ? trk_idx_t'(dat_r) : a_trk;
      b_slot_q <= rsp.rsv_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) b_direct_q <= 1'b0;
    else if (b_free) b_direct_q <= a_direct_go;
  end

  always_ff @(posedge clk) begin
    if (b_free && a_direct_go) b_line_q <= {dat_in.poison, dat_in.data};
  end

  // Unblock after the fill pass has installed the line
  logic [RAC_W-1:0] unblock_pick;
  logic unblock_any;
  logic unblock_fire;

  bd_rr_arb #(
      .N(NUM_RAC),
      .HOLD(1'b1)
  ) u_unblock_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(unblock_q),
      .advance(unblock_fire),
      // verilator lint_off PINCONNECTEMPTY
      // the index is enough, the one-hot grant is not used
      .gnt(),
      // verilator lint_on PINCONNECTEMPTY
      .gnt_idx(unblock_pick),
      .gnt_valid(unblock_any)
  );

  assign rsp_out.valid = unblock_any;
  assign rsp_out.hdr = home_hdr(
      MSG_UNBLOCK,
      cfg.cluster_id,
      fin_addr_q[unblock_pick],
      make_tag(
          cfg.cluster_id,
          cfg.epoch,
          unblock_pick,
          fin_gen_q[unblock_pick],
          fin_attempt_q[unblock_pick],
          fin_esc_q[unblock_pick])
  );
  assign rsp_out.data = '0;
  assign rsp_out.poison = 1'b0;
  assign unblock_fire = rsp_out.valid && rsp_out.ready;

  // entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_RAC; r++) begin
        st_q[r] <= R_IDLE;
        gen_q[r] <= '0;
        attempt_q[r] <= '0;
        addr_q[r] <= '0;
        type_q[r] <= MSG_NONE;
        way_q[r] <= '0;
        grant_q[r] <= GRANT_NONE;
        backoff_q[r] <= '0;
        live_head_q[r] <= '0;
        live_tail_q[r] <= '0;
        live_cores_q[r] <= '0;
        fin_addr_q[r] <= '0;
        fin_gen_q[r] <= '0;
        fin_attempt_q[r] <= '0;
        serve_head_q[r] <= '0;
        serve_tail_q[r] <= '0;
      end
      for (int t = 0; t < NUM_TRK; t++) next_q[t] <= '0;
      esc_q <= '0;
      victim_out_q <= '0;
      has_data_q <= '0;
      live_any_q <= '0;
      fin_active_q <= '0;
      fin_wait_q <= '0;
      unblock_q <= '0;
      fin_esc_q <= '0;
      fin_poison_q <= '0;
      serve_any_q <= '0;
    end else begin
      // backoff countdown
      for (int r = 0; r < NUM_RAC; r++) begin
        if (st_q[r] == R_BACKOFF) begin
          if (backoff_q[r] <= DELAY_W'(1)) st_q[r] <= R_SEND;
          else backoff_q[r] <= backoff_q[r] - 1'b1;
        end
      end

      // request sent
      if (req_fire) st_q[req_r] <= R_WAIT;

      // answers
      if (dat_take) begin
        st_q[dat_r] <= a_direct_go ? R_FILL : R_DATA;
        grant_q[dat_r] <= dat_in.hdr.grant;
        has_data_q[dat_r] <= 1'b1;
      end
      if (rsp_grant) begin
        st_q[rsp_r] <= R_DATA;
        grant_q[rsp_r] <= GRANT_E;
        has_data_q[rsp_r] <= 1'b0;
      end
      if (rsp_nack) begin
        st_q[rsp_r] <= R_BACKOFF;
        attempt_q[rsp_r] <= retry_attempt;
        esc_q[rsp_r] <= retry_esc;
        backoff_q[rsp_r] <= retry_delay;
      end

      // engine picked the owner
      if (a_go && !a_serve) st_q[a_r] <= R_FILL;

      // engine picked a reader
      if (a_go && a_serve) begin
        if (serve_head_q[a_r] == serve_tail_q[a_r]) serve_any_q[a_r] <= 1'b0;
        else serve_head_q[a_r] <= next_q[serve_head_q[a_r]];
      end

      // merges join the live list
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_merge[b]) begin
          if (live_any_q[ev[b].owner]) next_q[live_tail_q[ev[b].owner]] <= ev[b].trk;
          else live_head_q[ev[b].owner] <= ev[b].trk;
          live_tail_q[ev[b].owner] <= ev[b].trk;
          live_any_q[ev[b].owner] <= 1'b1;
          live_cores_q[ev[b].owner][ev[b].trk[TRK_W-1-:CORE_W]] <= 1'b1;
        end
      end

      // fill pass taken: the readers move to the serve list and the tag is kept
      if (b_fill_fire) begin
        st_q[b_r_q] <= R_IDLE;
        fin_active_q[b_r_q] <= 1'b1;
        fin_wait_q[b_r_q] <= 1'b1;
        fin_addr_q[b_r_q] <= addr_q[b_r_q];
        fin_gen_q[b_r_q] <= gen_q[b_r_q];
        fin_attempt_q[b_r_q] <= attempt_q[b_r_q];
        fin_esc_q[b_r_q] <= esc_q[b_r_q];
        fin_poison_q[b_r_q] <= has_data_q[b_r_q] && buf_poison;
        serve_any_q[b_r_q] <= !b_single;
        serve_head_q[b_r_q] <= live_any_q[b_r_q] ? live_head_q[b_r_q] : merge_trk[b_r_q];
        serve_tail_q[b_r_q] <= merge_hit[b_r_q] ? merge_trk[b_r_q] : live_tail_q[b_r_q];
        live_any_q[b_r_q] <= 1'b0;
        live_cores_q[b_r_q] <= '0;
      end

      // victim out
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_evict[b]) victim_out_q[ev[b].rac] <= 1'b1;
      end

      // fill installed
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_filled[b] && fin_wait_q[ev[b].rac]) begin
          fin_wait_q[ev[b].rac] <= 1'b0;
          unblock_q[ev[b].rac]  <= 1'b1;
        end
      end

      if (unblock_fire) unblock_q[unblock_pick] <= 1'b0;

      // the entry is free once its Unblock has left and its readers have their lines
      for (int r = 0; r < NUM_RAC; r++) begin
        if (fin_active_q[r] && !fin_wait_q[r] && !unblock_q[r] && !serve_any_q[r])
          fin_active_q[r] <= 1'b0;
      end

      // new misses
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_miss[b]) begin
          st_q[ev[b].trk] <= (req_fire && from_direct && direct_bank == BANK_W'(b)) ?
              R_WAIT : R_SEND;
          gen_q[ev[b].trk] <= gen_q[ev[b].trk] + 1'b1;
          attempt_q[ev[b].trk] <= '0;
          esc_q[ev[b].trk] <= (cfg.esc_threshold == '0);
          addr_q[ev[b].trk] <= ev[b].addr;
          type_q[ev[b].trk] <= ev[b].msg_type;
          way_q[ev[b].trk] <= ev[b].way;
          victim_out_q[ev[b].trk] <= !ev[b].victim_valid;
          has_data_q[ev[b].trk] <= 1'b0;
          grant_q[ev[b].trk] <= GRANT_NONE;
          live_any_q[ev[b].trk] <= 1'b0;
          live_cores_q[ev[b].trk] <= '0;
        end
      end
    end
  end

  // fill status for the tracker's phase
  always_comb begin
    for (int r = 0; r < NUM_RAC; r++) begin
      wake.rac_filling[r] = (st_q[r] == R_DATA) || (st_q[r] == R_FILL) ||
          ((st_q[r] == R_IDLE) && fin_wait_q[r]);
    end
  end

  // error reports, two ports into one log interface
  err_rec_t err_q[ERR_DEPTH];
  logic [ERR_PTR_W-1:0] err_wr_q;
  logic [ERR_PTR_W-1:0] err_rd_q;
  logic [ERR_PTR_W:0] err_count_q;
  logic dat_bad;
  logic rsp_bad;
  err_rec_t dat_rec;
  err_rec_t rsp_rec;

  assign dat_bad = dat_in.valid && (dat_syn != SYN_NONE);
  assign rsp_bad = rsp_in.valid && (rsp_syn != SYN_NONE);

  always_comb begin
    dat_rec = '0;
    dat_rec.syndrome = dat_syn;
    dat_rec.source = ERR_SRC_RAC;
    dat_rec.msg_type = dat_in.hdr.msg_type;
    dat_rec.src_node = dat_in.hdr.src;
    dat_rec.core = dat_r[RAC_W-1-:CORE_W];
    dat_rec.addr = dat_in.hdr.addr;
    rsp_rec = '0;
    rsp_rec.syndrome = rsp_syn;
    rsp_rec.source = ERR_SRC_RAC;
    rsp_rec.msg_type = rsp_in.hdr.msg_type;
    rsp_rec.src_node = rsp_in.hdr.src;
    rsp_rec.core = rsp_r[RAC_W-1-:CORE_W];
    rsp_rec.addr = rsp_in.hdr.addr;
  end

  assign err.valid = (err_count_q != '0);
  assign err.rec   = err_q[err_rd_q];

  // a report that finds the queue full is lost; the log counts only what arrives
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_wr_q <= '0;
      err_rd_q <= '0;
      err_count_q <= '0;
      for (int i = 0; i < ERR_DEPTH; i++) err_q[i] <= '0;
    end else begin
      logic [  ERR_PTR_W:0] count;
      logic [ERR_PTR_W-1:0] wr;
      count = err_count_q;
      wr = err_wr_q;
      if (err.valid) begin
        err_rd_q <= err_rd_q + 1'b1;
        count = count - 1'b1;
      end
      if (dat_bad && count != (ERR_PTR_W + 1)'(ERR_DEPTH)) begin
        err_q[wr] <= dat_rec;
        wr = wr + 1'b1;
        count = count + 1'b1;
      end
      if (rsp_bad && count != (ERR_PTR_W + 1)'(ERR_DEPTH)) begin
        err_q[wr] <= rsp_rec;
        wr = wr + 1'b1;
        count = count + 1'b1;
      end
      err_wr_q <= wr;
      err_count_q <= count;
    end
  end

endmodule
