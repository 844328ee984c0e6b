module bd_rac_req
  import bd_pkg::*;
  import bd_rac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bd_cfg_if.user cfg,
    bd_evt_if.listen evt[NUM_BANKS],
    bd_fab_tx_if.src req_out,
    bd_rac_ans_if.user ans,
    bd_rac_fin_if.user fin,
    bd_rac_state_if.req state
);

  rac_state_e st_q[NUM_RAC];
  logic [NUM_RAC-1:0][GEN_W-1:0] gen_q;
  logic [NUM_RAC-1:0][ATTEMPT_W-1:0] attempt_q;
  logic [NUM_RAC-1:0] esc_q;
  line_addr_t [NUM_RAC-1:0] addr_q;
  msg_type_e [NUM_RAC-1:0] type_q;
  way_t [NUM_RAC-1:0] way_q;
  logic [NUM_RAC-1:0] victim_out_q;
  grant_e [NUM_RAC-1:0] grant_q;
  logic [NUM_RAC-1:0] has_data_q;
  logic [NUM_RAC-1:0][DELAY_W-1:0] backoff_q;

  assign state.st = st_q;
  assign state.gen = gen_q;
  assign state.attempt = attempt_q;
  assign state.esc = esc_q;
  assign state.addr = addr_q;
  assign state.msg_type = type_q;
  assign state.way = way_q;
  assign state.victim_out = victim_out_q;
  assign state.grant = grant_q;
  assign state.has_data = has_data_q;

  // bank events
  logic [NUM_BANKS-1:0] ev_miss;
  logic [NUM_BANKS-1:0] ev_evict;
  bank_evt_t ev[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_evt
    assign ev[b] = evt[b].evt;
    assign ev_miss[b] = evt[b].valid && (evt[b].evt.kind == EVT_MISS);
    assign ev_evict[b] = evt[b].valid && (evt[b].evt.kind == EVT_EVICT_DONE);
  end

  // retry delay
  logic [ATTEMPT_W-1:0] nack_attempt;
  logic nack_esc;
  logic [ATTEMPT_W-1:0] retry_attempt;
  logic retry_esc;
  logic [DELAY_W-1:0] retry_delay;

  always_comb begin
    nack_attempt = '0;
    nack_esc = 1'b0;
    for (int r = 0; r < NUM_RAC; r++) begin
      if (ans.rsp_hot[r]) begin
        nack_attempt |= attempt_q[r];
        nack_esc |= esc_q[r];
      end
    end
  end

  assign retry_attempt = nack_attempt + 1'b1;
  assign retry_esc = nack_esc || (retry_attempt >= cfg.esc_threshold);

  bd_rac_backoff u_backoff (
      .clk(clk),
      .rst_n(rst_n),
      .seed(cfg.cluster_id),
      .base(cfg.backoff_base),
      .attempt(retry_attempt),
      .escalated(retry_esc),
      .delay(retry_delay)
  );

  // Request port: a held offer, retries, misses waiting in R_SEND, a miss from
  // the last cycle's P2 that was not offered, then a miss from this cycle's P2.
  logic [NUM_RAC-1:0] retry_vec;
  logic [NUM_RAC-1:0] miss_vec;
  logic [NUM_RAC-1:0] send_vec;
  logic [NUM_RAC-1:0] send_gnt;
  logic send_any;
  logic req_hold_q;
  fab_hdr_t req_hold_hdr_q;
  logic [NUM_RAC-1:0] req_hold_hot_q;
  logic [NUM_BANKS-1:0] p2_miss;
  logic direct_valid;
  logic [BANK_W-1:0] direct_bank;
  // verilator lint_off UNUSEDSIGNAL
  // a miss offered from P2 or from its event reads only its type, address and entry
  bank_evt_t direct_evt;
  bank_evt_t late_evt;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_RAC-1:0] direct_hot;
  logic from_direct;
  logic direct_fire;
  logic [NUM_BANKS-1:0] direct_offer_q;
  logic [NUM_BANKS-1:0] direct_sent_q;
  logic [NUM_BANKS-1:0] late_ready;
  logic late_valid;
  logic [BANK_W-1:0] late_bank;
  logic [NUM_RAC-1:0] late_hot;
  logic from_late;
  logic from_entry;
  logic [NUM_RAC-1:0] req_hot;
  logic req_fire;
  logic [GEN_W-1:0] req_gen;
  logic [ATTEMPT_W-1:0] req_attempt;
  logic req_esc;
  line_addr_t req_addr;
  logic [MSG_TYPE_W-1:0] req_type;
  logic [GEN_W-1:0] direct_gen;
  logic [GEN_W-1:0] late_gen;
  logic direct_busy;
  logic first_esc;
  logic first_esc_q;

  // the escalation of a first attempt is decided once, in the P2 cycle of its miss
  assign first_esc = cfg.esc_threshold == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) first_esc_q <= 1'b0;
    else first_esc_q <= first_esc;
  end

  always_comb begin
    for (int r = 0; r < NUM_RAC; r++) begin
      retry_vec[r] = st_q[r] == R_RETRY;
      miss_vec[r]  = (st_q[r] == R_SEND) && !fin.busy[r];
    end
  end

  assign send_vec = (retry_vec != '0) ? retry_vec : miss_vec;

  bd_rr_arb #(
      .N(NUM_RAC)
  ) u_send_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(send_vec),
      .advance(req_fire && from_entry),
      .gnt(send_gnt),
      // verilator lint_off PINCONNECTEMPTY
      // the one-hot grant selects the entry
      .gnt_idx(),
      // verilator lint_on PINCONNECTEMPTY
      .gnt_valid(send_any)
  );

  bank_evt_t p2_evt[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_p2
    assign p2_evt[b]  = evt[b].p2_evt;
    assign p2_miss[b] = evt[b].p2_valid && (evt[b].p2_evt.kind == EVT_MISS);
  end

  // Misses of the last cycle's P2 that were not offered then. The RAC keeps
  // its own copy of each P2 miss so that the offer starts from its registers
  // and not from the bank's event port.
  logic [NUM_BANKS-1:0] late_miss_q;
  bank_evt_t [NUM_BANKS-1:0] late_evt_q;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_late
    logic busy;

    always_ff @(posedge clk) begin
      if (!rst_n) late_miss_q[b] <= 1'b0;
      else late_miss_q[b] <= p2_miss[b];
    end

    always_ff @(posedge clk) begin
      if (p2_miss[b]) late_evt_q[b] <= p2_evt[b];
    end

    assign busy = (fin.busy & rac_hot(late_evt_q[b].trk)) != '0;
    assign late_ready[b] = late_miss_q[b] && !direct_offer_q[b] && !busy;
  end

  always_comb begin
    direct_valid = 1'b0;
    direct_bank = '0;
    late_valid = 1'b0;
    late_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (p2_miss[b]) begin
        direct_valid = 1'b1;
        direct_bank  = BANK_W'(b);
      end
      if (late_ready[b]) begin
        late_valid = 1'b1;
        late_bank  = BANK_W'(b);
      end
    end
  end

  assign direct_evt = p2_evt[direct_bank];
  assign direct_hot = rac_hot(direct_evt.trk);
  assign direct_busy = (fin.busy & direct_hot) != '0;
  assign late_evt = late_evt_q[late_bank];
  assign late_hot = rac_hot(late_evt.trk);
  assign from_entry = !req_hold_q && send_any;
  assign from_late = !req_hold_q && !send_any && late_valid;
  assign from_direct = !req_hold_q && !send_any && !late_valid && direct_valid && !direct_busy;

  always_comb begin
    if (req_hold_q) req_hot = req_hold_hot_q;
    else if (from_entry) req_hot = send_gnt;
    else if (from_late) req_hot = late_hot;
    else req_hot = direct_hot;
  end

  always_comb begin
    req_gen = '0;
    req_attempt = '0;
    req_esc = 1'b0;
    req_addr = '0;
    req_type = '0;
    direct_gen = '0;
    late_gen = '0;
    for (int r = 0; r < NUM_RAC; r++) begin
      if (send_gnt[r]) begin
        req_gen |= gen_q[r];
        req_attempt |= attempt_q[r];
        req_esc |= esc_q[r];
        req_addr |= addr_q[r];
        req_type |= type_q[r];
      end
      if (direct_hot[r]) direct_gen |= gen_q[r];
      if (late_hot[r]) late_gen |= gen_q[r];
    end
  end

  always_comb begin
    req_out.valid = req_hold_q || send_any || late_valid || from_direct;
    if (req_hold_q) begin
      req_out.hdr = req_hold_hdr_q;
    end else if (from_entry) begin
      req_out.hdr = home_hdr(
        msg_type_e'(req_type),
        cfg.cluster_id,
        req_addr,
        make_tag(
          cfg.cluster_id, cfg.epoch, rac_idx_t'(hot_index(send_gnt)), req_gen, req_attempt, req_esc)
      );
    end else if (from_late) begin
      req_out.hdr = home_hdr(
        late_evt.msg_type,
        cfg.cluster_id,
        late_evt.addr,
        make_tag(
          cfg.cluster_id, cfg.epoch, late_evt.trk, late_gen + 1'b1, '0, first_esc_q)
      );
    end else begin
      req_out.hdr = home_hdr(
        direct_evt.msg_type,
        cfg.cluster_id,
        direct_evt.addr,
        make_tag(
          cfg.cluster_id, cfg.epoch, direct_evt.trk, direct_gen + 1'b1, '0, first_esc)
      );
    end
  end

  function automatic logic [RAC_W-1:0] hot_index(input logic [NUM_RAC-1:0] hot);
    hot_index = '0;
    for (int r = 0; r < NUM_RAC; r++) if (hot[r]) hot_index |= RAC_W'(r);
  endfunction

  assign req_out.data = '0;
  assign req_out.poison = 1'b0;
  assign req_fire = req_out.valid && req_out.ready;
  assign direct_fire = req_fire && from_direct;

  // an offer not taken is held as it was, since the entry's fields may still be changing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_hold_q <= 1'b0;
      req_hold_hot_q <= '0;
      direct_offer_q <= '0;
      direct_sent_q <= '0;
    end else begin
      req_hold_q <= req_out.valid && !req_out.ready;
      req_hold_hot_q <= req_hot;
      direct_offer_q <= '0;
      direct_sent_q <= '0;
      if (from_direct) direct_offer_q[direct_bank] <= 1'b1;
      if (direct_fire) direct_sent_q[direct_bank] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_out.valid && !req_out.ready) req_hold_hdr_q <= req_out.hdr;
  end

  // entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_RAC; r++) st_q[r] <= R_IDLE;
      gen_q <= '0;
      attempt_q <= '0;
      addr_q <= '0;
      for (int r = 0; r < NUM_RAC; r++) begin
        type_q[r]  <= MSG_NONE;
        grant_q[r] <= GRANT_NONE;
      end
      way_q <= '0;
      backoff_q <= '0;
      esc_q <= '0;
      victim_out_q <= '0;
      has_data_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RAC; r++) begin
        // backoff countdown
        if (st_q[r] == R_BACKOFF) begin
          if (backoff_q[r] <= DELAY_W'(1)) st_q[r] <= R_RETRY;
          else backoff_q[r] <= backoff_q[r] - 1'b1;
        end

        // Request sent. A miss sent from P2 waits for its registered event,
        // which also brings its address and generation.
        if (req_fire && req_hot[r] && !from_direct) st_q[r] <= R_WAIT;

        // answers
        if (ans.dat_take && ans.dat_hot[r]) begin
          st_q[r] <= fin.direct_go ? R_IDLE : R_DATA;
          grant_q[r] <= ans.dat_grant;
          has_data_q[r] <= 1'b1;
        end
        if (ans.rsp_grant && ans.rsp_hot[r]) begin
          st_q[r] <= R_DATA;
          grant_q[r] <= GRANT_E;
          has_data_q[r] <= 1'b0;
        end
        if (ans.rsp_nack && ans.rsp_hot[r]) begin
          st_q[r] <= R_BACKOFF;
          attempt_q[r] <= retry_attempt;
          esc_q[r] <= retry_esc;
          backoff_q[r] <= retry_delay;
        end

        // fill engine progress
        if (fin.own_go && fin.own_hot[r]) st_q[r] <= R_FILL;
        if (fin.fill_fire && fin.fill_hot[r]) st_q[r] <= R_IDLE;

        // victim out
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (ev_evict[b] && ev[b].rac == rac_idx_t'(r)) victim_out_q[r] <= 1'b1;
        end

        // new misses
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (ev_miss[b] && ev[b].trk == trk_idx_t'(r)) begin
            st_q[r] <= (direct_sent_q[b] || (req_fire && req_hot[r])) ? R_WAIT : R_SEND;
            gen_q[r] <= gen_q[r] + 1'b1;
            attempt_q[r] <= '0;
            esc_q[r] <= first_esc_q;
            addr_q[r] <= ev[b].addr;
            type_q[r] <= ev[b].msg_type;
            way_q[r] <= ev[b].way;
            victim_out_q[r] <= !ev[b].victim_valid;
            has_data_q[r] <= 1'b0;
            grant_q[r] <= GRANT_NONE;
          end
        end
      end
    end
  end

endmodule
