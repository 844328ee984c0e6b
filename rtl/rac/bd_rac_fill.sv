module bd_rac_fill
  import bd_pkg::*;
  import bd_rac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bd_cfg_if.user cfg,
    bd_evt_if.listen evt[NUM_BANKS],
    bd_pass_if.src fill[NUM_BANKS],
    bd_fab_tx_if.src rsp_out,
    bd_line_hold_if.rac hold,
    bd_rsp_if.writer rsp,
    bd_wake_if.rac wake,
    bd_rac_state_if.view state,
    bd_rac_ans_if.user ans,
    bd_rac_fin_if.fill fin
);

  // readers merged on the current request, a list threaded through the tracker index
  logic [NUM_RAC-1:0] live_any_q;
  trk_idx_t [NUM_RAC-1:0] live_head_q;
  trk_idx_t [NUM_RAC-1:0] live_tail_q;
  core_vec_t [NUM_RAC-1:0] live_cores_q;
  trk_idx_t [NUM_TRK-1:0] next_q;

  // a fill that has left keeps its tag for the Unblock and its readers to serve
  logic [NUM_RAC-1:0] fin_active_q;
  logic [NUM_RAC-1:0] fin_wait_q;
  logic [NUM_RAC-1:0] unblock_q;
  logic [NUM_RAC-1:0] unblock_out_q;
  line_addr_t [NUM_RAC-1:0] fin_addr_q;
  logic [NUM_RAC-1:0][GEN_W-1:0] fin_gen_q;
  logic [NUM_RAC-1:0][ATTEMPT_W-1:0] fin_attempt_q;
  logic [NUM_RAC-1:0] fin_esc_q;
  logic [NUM_RAC-1:0] fin_poison_q;
  logic [NUM_RAC-1:0] serve_any_q;
  trk_idx_t [NUM_RAC-1:0] serve_head_q;
  trk_idx_t [NUM_RAC-1:0] serve_tail_q;

  // status for the tracker
  logic [NUM_RAC-1:0] closed_q;
  logic [NUM_TRK-1:0] served_q;

  assign fin.active  = fin_active_q;
  assign fin.busy    = serve_any_q | fin_wait_q;
  assign fin.gen     = fin_gen_q;
  assign fin.attempt = fin_attempt_q;
  assign fin.addr    = fin_addr_q;

  // bank events
  bank_evt_t ev[NUM_BANKS];
  logic [NUM_BANKS-1:0] ev_valid;
  logic fill_ready[NUM_BANKS];
  logic [NUM_BANKS-1:0] ev_miss;
  logic [NUM_BANKS-1:0] ev_merge;
  logic [NUM_BANKS-1:0] ev_filled;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_evt
    assign ev[b] = evt[b].evt;
    assign ev_valid[b] = evt[b].valid;
    assign fill_ready[b] = fill[b].ready;
    assign ev_miss[b] = evt[b].valid && (evt[b].evt.kind == EVT_MISS);
    assign ev_filled[b] = evt[b].valid && (evt[b].evt.kind == EVT_FILL_DONE);
  end

  // merges once the owner's answer is fixed are refused, and the tracker replays the reader
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      ev_merge[b] = ev_valid[b] && (ev[b].kind == EVT_MERGE) &&
          ((closed_q & rac_hot(ev[b].owner)) == '0);
    end
  end

  logic [NUM_RAC-1:0] merge_hit;
  trk_idx_t [NUM_RAC-1:0] merge_trk;

  always_comb begin
    merge_hit = '0;
    merge_trk = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (ev_merge[b]) begin
        merge_hit[ev[b].owner] = 1'b1;
        merge_trk[ev[b].owner] = ev[b].trk;
      end
    end
  end

  // direct path: the owner's line and fill pass from the fabric-in register
  logic early_rsv_q;
  core_t early_core_q;
  logic [RSP_SLOT_W-1:0] early_slot_q;
  logic [NUM_BANKS-1:0] reg_valid_q;
  pass_t reg_pass_q[NUM_BANKS];
  logic b_valid_q;

  line_addr_t d_addr;
  logic [MSG_TYPE_W-1:0] d_type;
  way_t d_way;
  logic d_live_any;
  trk_idx_t d_live_head;
  trk_idx_t d_live_tail;
  core_vec_t d_live_cores;
  logic d_merge_hit;
  trk_idx_t d_merge_trk;
  bank_t d_bank;
  logic d_single;
  core_vec_t d_cores;
  pass_t d_pass;
  rsp_line_t d_line;
  logic go;

  always_comb begin
    d_addr = '0;
    d_type = '0;
    d_way = '0;
    d_live_any = 1'b0;
    d_live_head = '0;
    d_live_tail = '0;
    d_live_cores = '0;
    d_merge_hit = 1'b0;
    d_merge_trk = '0;
    for (int r = 0; r < NUM_RAC; r++) begin
      if (ans.dat_hot[r]) begin
        d_addr |= state.addr[r];
        d_type |= state.msg_type[r];
        d_way |= state.way[r];
        d_live_any |= live_any_q[r];
        d_live_head |= live_head_q[r];
        d_live_tail |= live_tail_q[r];
        d_live_cores |= live_cores_q[r];
        d_merge_hit |= merge_hit[r];
        d_merge_trk |= merge_trk[r];
      end
    end
  end

  assign d_bank = addr_bank(d_addr);
  assign d_single = !d_live_any && !d_merge_hit;
  assign go = ans.dat_take && ans.dat_fast && early_rsv_q && !b_valid_q && !reg_valid_q[d_bank];

  always_comb begin
    d_cores = d_live_cores;
    d_cores[ans.dat_r[RAC_W-1-:CORE_W]] = 1'b1;
    if (d_merge_hit) d_cores[d_merge_trk[TRK_W-1-:CORE_W]] = 1'b1;
  end

  always_comb begin
    d_pass = '0;
    d_pass.kind = PASS_FILL;
    d_pass.addr = d_addr;
    d_pass.trk = trk_idx_t'(ans.dat_r);
    d_pass.op = owner_op(msg_type_e'(d_type));
    d_pass.rac = ans.dat_r;
    d_pass.fwd_type = MSG_NONE;
    d_pass.way = d_way;
    d_pass.grant = ans.dat_grant;
    d_pass.cores = d_cores;
    d_pass.has_data = 1'b1;
    d_pass.poison = ans.dat_poison;
    d_pass.data = ans.dat_data;
  end

  always_comb begin
    d_line = '0;
    d_line.op = fill_rsp_op(owner_op(msg_type_e'(d_type)), ans.dat_grant, 1'b1, d_single);
    d_line.id = ans.dat_r[TXN_ID_W-1:0];
    d_line.addr = d_addr;
    d_line.data = ans.dat_data;
    d_line.poison = {BEATS{ans.dat_poison}};
  end

  // The slot is asked for while the answer is still on the fabric port, so it
  // is held when the checks are known, and given back if the answer does not
  // go direct.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_rsv_q  <= 1'b0;
      early_core_q <= '0;
      early_slot_q <= '0;
    end else begin
      early_rsv_q  <= ans.dat_port_valid && rsp.rsv_grant;
      early_core_q <= ans.dat_port_core;
      early_slot_q <= rsp.rsv_slot;
    end
  end

  assign rsp.cancel_valid = early_rsv_q && !go;
  assign rsp.cancel_core  = early_core_q;
  assign rsp.cancel_slot  = early_slot_q;

  // fill engine, stage A: reserve a response line and read the buffer
  logic [NUM_RAC-1:0] own_vec;
  logic [NUM_RAC-1:0] own_gnt;
  logic [NUM_RAC-1:0] serve_gnt;
  logic [RAC_W-1:0] own_pick;
  logic [RAC_W-1:0] serve_pick;
  logic own_any;
  logic serve_any;
  logic prefer_serve_q;
  logic a_serve;
  logic a_valid;
  rac_idx_t a_r;
  logic [NUM_RAC-1:0] a_hot;
  trk_idx_t a_head;
  trk_idx_t a_tail;
  trk_idx_t a_trk;
  trk_idx_t a_next;
  logic a_try;
  logic a_go;

  logic b_owner_q;
  rac_idx_t b_r_q;
  logic [NUM_RAC-1:0] b_hot_q;
  trk_idx_t b_trk_q;
  logic [RSP_SLOT_W-1:0] b_slot_q;
  logic b_fill_fire;
  logic b_free;

  always_comb begin
    for (int r = 0; r < NUM_RAC; r++) begin
      own_vec[r] = (state.st[r] == R_DATA) && state.victim_out[r] && !fin_active_q[r];
    end
  end

  bd_rr_arb #(
      .N(NUM_RAC)
  ) u_own_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(own_vec),
      .advance(a_try && !a_serve),
      .gnt(own_gnt),
      .gnt_idx(own_pick),
      .gnt_valid(own_any)
  );

  bd_rr_arb #(
      .N(NUM_RAC)
  ) u_serve_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(serve_any_q),
      .advance(a_try && a_serve),
      .gnt(serve_gnt),
      .gnt_idx(serve_pick),
      .gnt_valid(serve_any)
  );

  assign a_serve = serve_any && (prefer_serve_q || !own_any);
  assign a_valid = own_any || serve_any;
  assign a_r = a_serve ? serve_pick : own_pick;
  assign a_hot = a_serve ? serve_gnt : own_gnt;

  always_comb begin
    a_head = '0;
    a_tail = '0;
    a_next = '0;
    for (int r = 0; r < NUM_RAC; r++) begin
      if (serve_gnt[r]) begin
        a_head |= serve_head_q[r];
        a_tail |= serve_tail_q[r];
      end
    end
    for (int t = 0; t < NUM_TRK; t++) begin
      if (a_head == trk_idx_t'(t)) a_next |= next_q[t];
    end
  end

  assign a_trk = a_serve ? a_head : trk_idx_t'(a_r);
  assign b_free = !b_valid_q || !b_owner_q || b_fill_fire;
  assign a_try = a_valid && b_free && !ans.dat_port_valid;
  assign a_go = a_try && rsp.rsv_grant;

  assign rsp.rsv_valid = ans.dat_port_valid || a_try;
  assign rsp.rsv_core = ans.dat_port_valid ? ans.dat_port_core : a_trk[TRK_W-1-:CORE_W];

  assign fin.own_go = a_go && !a_serve;
  assign fin.own_hot = own_gnt;
  assign fin.direct_go = go;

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
      .wen  (ans.dat_take),
      .waddr(ans.dat_r),
      .wdata({ans.dat_poison, ans.dat_data})
  );

  assign buf_data   = buf_rdata[LINE_W-1:0];
  assign buf_poison = buf_rdata[LINE_W];

  // stage B: the owner's line goes with the fill pass, readers follow
  line_addr_t b_addr;
  logic [MSG_TYPE_W-1:0] b_type;
  way_t b_way;
  logic [GRANT_W-1:0] b_grant;
  logic b_has_data;
  logic b_live_any;
  trk_idx_t b_live_head;
  trk_idx_t b_live_tail;
  core_vec_t b_live_cores;
  logic b_merge_hit;
  trk_idx_t b_merge_trk;
  line_addr_t b_fin_addr;
  logic b_fin_poison;
  bank_t b_bank;
  core_vec_t b_cores;
  logic b_single;
  pass_t b_pass;
  logic b_write;
  rsp_line_t b_line;

  always_comb begin
    b_addr = '0;
    b_type = '0;
    b_way = '0;
    b_grant = '0;
    b_has_data = 1'b0;
    b_live_any = 1'b0;
    b_live_head = '0;
    b_live_tail = '0;
    b_live_cores = '0;
    b_merge_hit = 1'b0;
    b_merge_trk = '0;
    b_fin_addr = '0;
    b_fin_poison = 1'b0;
    for (int r = 0; r < NUM_RAC; r++) begin
      if (b_hot_q[r]) begin
        b_addr |= state.addr[r];
        b_type |= state.msg_type[r];
        b_way |= state.way[r];
        b_grant |= state.grant[r];
        b_has_data |= state.has_data[r];
        b_live_any |= live_any_q[r];
        b_live_head |= live_head_q[r];
        b_live_tail |= live_tail_q[r];
        b_live_cores |= live_cores_q[r];
        b_merge_hit |= merge_hit[r];
        b_merge_trk |= merge_trk[r];
        b_fin_addr |= fin_addr_q[r];
        b_fin_poison |= fin_poison_q[r];
      end
    end
  end

  assign b_bank   = addr_bank(b_addr);
  assign b_single = !b_live_any && !b_merge_hit;

  always_comb begin
    b_cores = b_live_cores;
    b_cores[b_r_q[RAC_W-1-:CORE_W]] = 1'b1;
    if (b_merge_hit) b_cores[b_merge_trk[TRK_W-1-:CORE_W]] = 1'b1;
  end

  always_comb begin
    b_pass = '0;
    b_pass.kind = PASS_FILL;
    b_pass.addr = b_addr;
    b_pass.trk = trk_idx_t'(b_r_q);
    b_pass.op = owner_op(msg_type_e'(b_type));
    b_pass.rac = b_r_q;
    b_pass.fwd_type = MSG_NONE;
    b_pass.way = b_way;
    b_pass.grant = grant_e'(b_grant);
    b_pass.cores = b_cores;
    b_pass.has_data = b_has_data;
    b_pass.poison = b_has_data && buf_poison;
    b_pass.data = buf_data;
  end

  // The owner leaves stage B whenever its bank's fill register is free, and the
  // pass waits there if P0 does not take it. Waiting on P0 here would put the
  // bank's arbitration (and rst_n) in front of the core's beat 0.
  assign b_fill_fire = b_valid_q && b_owner_q && !reg_valid_q[b_bank];
  assign b_write = b_fill_fire || (b_valid_q && !b_owner_q);
  assign fin.fill_fire = b_fill_fire;
  assign fin.fill_hot = b_hot_q;

  always_comb begin
    b_line = '0;
    b_line.data = buf_data;
    if (b_owner_q) begin
      b_line.op =
          fill_rsp_op(owner_op(msg_type_e'(b_type)), grant_e'(b_grant), b_has_data, b_single);
      b_line.addr = b_addr;
      b_line.poison = {BEATS{b_has_data && buf_poison}};
    end else begin
      b_line.op = RSP_DATAS;
      b_line.addr = b_fin_addr;
      b_line.poison = {BEATS{b_fin_poison}};
    end
    b_line.id = b_trk_q[TXN_ID_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_owner_q <= 1'b0;
      b_r_q <= '0;
      b_hot_q <= '0;
      b_trk_q <= '0;
      b_slot_q <= '0;
    end else if (b_free) begin
      b_valid_q <= a_go;
      b_owner_q <= !a_serve;
      b_r_q <= a_r;
      b_hot_q <= a_hot;
      b_trk_q <= a_trk;
      b_slot_q <= rsp.rsv_slot;
    end
  end

  // response writes: the direct path never meets a busy stage B
  assign rsp.wr_valid = go || b_write;
  assign rsp.wr_core  = go ? early_core_q : b_trk_q[TRK_W-1-:CORE_W];
  assign rsp.wr_slot  = go ? early_slot_q : b_slot_q;
  assign rsp.wr_line  = go ? d_line : b_line;

  // fill passes: the direct path or stage B, else the bank's fill register
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_fill
    logic  direct_here;
    logic  engine_here;
    logic  offer_here;
    pass_t offer_pass;

    assign direct_here = go && (d_bank == bank_t'(b));
    assign engine_here = b_fill_fire && (b_bank == bank_t'(b));
    assign offer_here = direct_here || engine_here;
    assign offer_pass = direct_here ? d_pass : b_pass;

    assign fill[b].valid = offer_here || reg_valid_q[b];
    assign fill[b].pass = offer_here ? offer_pass : reg_pass_q[b];

    always_ff @(posedge clk) begin
      if (!rst_n) reg_valid_q[b] <= 1'b0;
      else if (offer_here && !fill_ready[b]) reg_valid_q[b] <= 1'b1;
      else if (fill_ready[b]) reg_valid_q[b] <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (offer_here) reg_pass_q[b] <= offer_pass;
    end
  end

  // Unblock after the fill pass has installed the line
  logic [NUM_RAC-1:0] unblock_gnt;
  logic [RAC_W-1:0] unblock_pick;
  logic unblock_any;
  logic unblock_fire;
  line_addr_t unblock_addr;
  logic [GEN_W-1:0] unblock_gen;
  logic [ATTEMPT_W-1:0] unblock_attempt;
  logic unblock_esc;

  bd_rr_arb #(
      .N(NUM_RAC),
      .HOLD(1'b1)
  ) u_unblock_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(unblock_q),
      .advance(unblock_fire),
      .gnt(unblock_gnt),
      .gnt_idx(unblock_pick),
      .gnt_valid(unblock_any)
  );

  always_comb begin
    unblock_addr = '0;
    unblock_gen = '0;
    unblock_attempt = '0;
    unblock_esc = 1'b0;
    for (int r = 0; r < NUM_RAC; r++) begin
      if (unblock_gnt[r]) begin
        unblock_addr |= fin_addr_q[r];
        unblock_gen |= fin_gen_q[r];
        unblock_attempt |= fin_attempt_q[r];
        unblock_esc |= fin_esc_q[r];
      end
    end
  end

  assign rsp_out.valid = unblock_any;
  assign rsp_out.hdr = home_hdr(
      MSG_UNBLOCK,
      cfg.cluster_id,
      unblock_addr,
      make_tag(
          cfg.cluster_id, cfg.epoch, unblock_pick, unblock_gen, unblock_attempt, unblock_esc)
  );
  assign rsp_out.data = '0;
  assign rsp_out.poison = 1'b0;
  assign unblock_fire = rsp_out.valid && rsp_out.ready;

  // From the fill until the Unblock has left the port, no REQ or DAT message
  // about the line may leave.
  logic [NUM_RAC-1:0] unblock_due;
  logic [NUM_RAC-1:0] req_line_hit;
  logic [NUM_RAC-1:0] dat_line_hit;

  always_comb begin
    for (int r = 0; r < NUM_RAC; r++) begin
      unblock_due[r]  = fin_wait_q[r] || unblock_q[r] || unblock_out_q[r];
      req_line_hit[r] = fin_addr_q[r] == hold.req_addr;
      dat_line_hit[r] = fin_addr_q[r] == hold.dat_addr;
    end
  end

  assign hold.req_hold = (unblock_due & req_line_hit) != '0;
  assign hold.dat_hold = (unblock_due & dat_line_hit) != '0;

  // Unblocks transferred on the RSP port
  logic [NUM_RAC-1:0] unblock_left;

  always_comb begin
    for (int r = 0; r < NUM_RAC; r++)
      unblock_left[r] = hold.unblock_sent && (hold.unblock_entry == rac_idx_t'(r));
  end

  // the owner's line is written by the direct path or by stage B, never both at once
  logic load;
  logic [NUM_RAC-1:0] load_hot;
  logic load_poison;
  logic load_single;
  logic load_live_any;
  trk_idx_t load_live_head;
  trk_idx_t load_live_tail;
  logic load_merge_hit;
  trk_idx_t load_merge_trk;

  assign load = go || b_fill_fire;
  assign load_hot = go ? ans.dat_hot : b_hot_q;
  assign load_poison = go ? ans.dat_poison : b_has_data && buf_poison;
  assign load_single = go ? d_single : b_single;
  assign load_live_any = go ? d_live_any : b_live_any;
  assign load_live_head = go ? d_live_head : b_live_head;
  assign load_live_tail = go ? d_live_tail : b_live_tail;
  assign load_merge_hit = go ? d_merge_hit : b_merge_hit;
  assign load_merge_trk = go ? d_merge_trk : b_merge_trk;

  // reader lists and the tags of fills that have left
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_head_q <= '0;
      live_tail_q <= '0;
      live_cores_q <= '0;
      fin_addr_q <= '0;
      fin_gen_q <= '0;
      fin_attempt_q <= '0;
      serve_head_q <= '0;
      serve_tail_q <= '0;
      next_q <= '0;
      live_any_q <= '0;
      fin_active_q <= '0;
      fin_wait_q <= '0;
      unblock_q <= '0;
      unblock_out_q <= '0;
      fin_esc_q <= '0;
      fin_poison_q <= '0;
      serve_any_q <= '0;
      closed_q <= '0;
    end else begin
      // engine picked a reader
      for (int r = 0; r < NUM_RAC; r++) begin
        if (a_go && a_serve && serve_gnt[r]) begin
          if (a_head == a_tail) serve_any_q[r] <= 1'b0;
          else serve_head_q[r] <= a_next;
        end
      end

      // merges join the live list
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_merge[b]) begin
          logic owner_any;
          trk_idx_t owner_tail;
          owner_any  = 1'b0;
          owner_tail = '0;
          for (int r = 0; r < NUM_RAC; r++) begin
            if (ev[b].owner == trk_idx_t'(r)) begin
              owner_any |= live_any_q[r];
              owner_tail |= live_tail_q[r];
            end
          end
          if (owner_any) next_q[owner_tail] <= ev[b].trk;
          else live_head_q[ev[b].owner] <= ev[b].trk;
          live_tail_q[ev[b].owner] <= ev[b].trk;
          live_any_q[ev[b].owner] <= 1'b1;
          live_cores_q[ev[b].owner][ev[b].trk[TRK_W-1-:CORE_W]] <= 1'b1;
        end
      end

      for (int r = 0; r < NUM_RAC; r++) begin
        // owner answered: the readers move to the serve list and the tag is kept
        if (load && load_hot[r]) begin
          fin_active_q[r] <= 1'b1;
          fin_wait_q[r] <= 1'b1;
          fin_addr_q[r] <= state.addr[r];
          fin_gen_q[r] <= state.gen[r];
          fin_attempt_q[r] <= state.attempt[r];
          fin_esc_q[r] <= state.esc[r];
          fin_poison_q[r] <= load_poison;
          serve_any_q[r] <= !load_single;
          serve_head_q[r] <= load_live_any ? load_live_head : load_merge_trk;
          serve_tail_q[r] <= load_merge_hit ? load_merge_trk : load_live_tail;
          live_any_q[r] <= 1'b0;
          live_cores_q[r] <= '0;
          closed_q[r] <= 1'b1;
        end

        // fill installed
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (ev_filled[b] && ev[b].rac == rac_idx_t'(r) && fin_wait_q[r]) begin
            fin_wait_q[r] <= 1'b0;
            unblock_q[r]  <= 1'b1;
          end
        end

        // Unblock handed to the fabric out, then transferred on the port
        if (unblock_fire && unblock_gnt[r]) begin
          unblock_q[r] <= 1'b0;
          unblock_out_q[r] <= 1'b1;
        end
        if (unblock_left[r]) unblock_out_q[r] <= 1'b0;

        // The record stays until the Unblock has been transferred, not only
        // handed to the fabric out, so an answer to the next request waits in
        // the line buffer and the entry's Unblocks leave in request order.
        if (fin_active_q[r] && !fin_wait_q[r] && !unblock_q[r] &&
            (!unblock_out_q[r] || unblock_left[r]) && !serve_any_q[r])
          fin_active_q[r] <= 1'b0;

        // new misses
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (ev_miss[b] && ev[b].trk == trk_idx_t'(r)) begin
            live_any_q[r] <= 1'b0;
            live_cores_q[r] <= '0;
            closed_q[r] <= 1'b0;
          end
        end
      end
    end
  end

  // tracker entries whose line the RAC has written, until their next request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TRK; t++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (ev_valid[b] && (ev[b].kind == EVT_MISS || ev[b].kind == EVT_MERGE) &&
              ev[b].trk == trk_idx_t'(t))
            served_q[t] <= 1'b0;
        end
        if (rsp.wr_valid && {rsp.wr_core, rsp.wr_line.id} == trk_idx_t'(t)) served_q[t] <= 1'b1;
      end
    end
  end

  // fill status of the current request, for the tracker's phase
  always_comb begin
    for (int r = 0; r < NUM_RAC; r++) begin
      wake.rac_filling[r] = (state.st[r] == R_DATA) || (state.st[r] == R_FILL) ||
          ((state.st[r] == R_IDLE) && fin_wait_q[r]);
    end
  end

  assign wake.rac_served = served_q;
  assign wake.rac_merge_closed = closed_q;

endmodule
