module bd_rac_formal
  import bd_pkg::*;
  import bd_rac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cluster_t cluster_id,
    input epoch_t epoch,
    input logic [7:0] backoff_base,
    input logic [ATTEMPT_W-1:0] esc_threshold,
    input logic [NUM_BANKS-1:0] p2_valid,
    input bank_evt_t p2_evt[NUM_BANKS],
    input logic req_ready,
    input logic dat_port_valid,
    input fab_hdr_t dat_port_hdr,
    input logic dat_pass,
    input line_t dat_data,
    input logic dat_poison,
    input logic rsp_valid,
    input fab_hdr_t rsp_hdr,
    input logic [NUM_RAC-1:0] fin_active,
    input logic [NUM_RAC-1:0] fin_busy,
    input logic [NUM_RAC-1:0][GEN_W-1:0] fin_gen,
    input logic [NUM_RAC-1:0][ATTEMPT_W-1:0] fin_attempt,
    input line_addr_t [NUM_RAC-1:0] fin_addr,
    input logic own_go,
    input rac_idx_t own_r,
    input logic direct_go,
    input logic fill_fire,
    input rac_idx_t fill_r,
    input rac_idx_t watch
);

  bd_cfg_if cfg ();
  bd_evt_if evt[NUM_BANKS] ();
  bd_fab_tx_if req_out ();
  bd_fab_rx_if dat_port ();
  bd_fab_rx_if dat_in ();
  bd_fab_rx_if rsp_in ();
  bd_err_if err_dat ();
  bd_err_if err_rsp ();
  bd_rac_state_if state ();
  bd_rac_ans_if ans ();
  bd_rac_fin_if fin ();

  bd_rac_req u_req (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .evt(evt),
      .req_out(req_out),
      .ans(ans),
      .fin(fin),
      .state(state)
  );

  bd_rac_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .dat_port(dat_port),
      .rsp_in(rsp_in),
      .dat_in(dat_in),
      .state(state),
      .fin(fin),
      .ans(ans),
      .err_dat(err_dat),
      .err_rsp(err_rsp)
  );

  // environment: settings, bank decisions a cycle ahead of their events, the fabric in
  localparam line_addr_t LINES = 8;

  logic started_q = 1'b0;
  logic [$bits(cluster_t)+$bits(epoch_t)+RAC_W-1:0] cfg_q;
  logic dat_valid_q;
  fab_hdr_t dat_hdr_q;

  assign cfg.cluster_id = cluster_id;
  assign cfg.epoch = epoch;
  assign cfg.backoff_base = backoff_base;
  assign cfg.esc_threshold = esc_threshold;
  assign cfg.ecc_inject_valid = 1'b0;
  assign cfg.ecc_inject_bits = '0;

  logic [NUM_BANKS-1:0] ev_valid_q;
  bank_evt_t ev_q[NUM_BANKS];

  always_ff @(posedge clk) begin
    if (!rst_n) ev_valid_q <= '0;
    else ev_valid_q <= p2_valid;
    for (int b = 0; b < NUM_BANKS; b++) ev_q[b] <= p2_evt[b];
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign evt[b].p2_valid = p2_valid[b];
    assign evt[b].p2_evt = p2_evt[b];
    assign evt[b].valid = ev_valid_q[b];
    assign evt[b].evt = ev_q[b];
  end

  assign req_out.ready = req_ready;
  assign dat_port.valid = dat_port_valid;
  assign dat_port.hdr = dat_port_hdr;
  assign dat_port.data = '0;
  assign dat_port.poison = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    cfg_q <= {cluster_id, epoch, watch};
    if (!rst_n) dat_valid_q <= 1'b0;
    else dat_valid_q <= dat_port_valid;
    dat_hdr_q <= dat_port_hdr;
  end

  // a message that fails the port checks never reaches the RAC
  assign dat_in.valid = dat_valid_q && dat_pass;
  assign dat_in.hdr = dat_hdr_q;
  assign dat_in.data = dat_data;
  assign dat_in.poison = dat_poison;
  assign rsp_in.valid = rsp_valid;
  assign rsp_in.hdr = rsp_hdr;
  assign rsp_in.data = '0;
  assign rsp_in.poison = 1'b0;

  assign fin.active = fin_active;
  assign fin.busy = fin_busy;
  assign fin.gen = fin_gen;
  assign fin.attempt = fin_attempt;
  assign fin.addr = fin_addr;
  assign fin.own_go = own_go;
  assign fin.own_hot = rac_hot(own_r);
  assign fin.direct_go = direct_go;
  assign fin.fill_fire = fill_fire;
  assign fin.fill_hot = rac_hot(fill_r);

  logic [NUM_RAC-1:0] live;
  logic [NUM_RAC-1:0] pending;

  always_comb begin
    for (int r = 0; r < NUM_RAC; r++) live[r] = state.st[r] != R_IDLE;
    pending = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (ev_valid_q[b] && ev_q[b].kind == EVT_MISS) pending[ev_q[b].trk] = 1'b1;
    end
  end

  // The tracker issues a miss only for an idle entry whose line no other
  // entry holds. BACKOFF_BASE and ESC_THRESHOLD may be written at any time,
  // and the other settings change only in reset.
  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q && rst_n) assume (cfg_q == {cluster_id, epoch, watch});

    // only entries that exist are named
    assume (watch < NUM_RAC && own_r < NUM_RAC && fill_r < NUM_RAC);
    for (int b = 0; b < NUM_BANKS; b++) assume (p2_evt[b].trk < NUM_RAC);

    // eight lines and short windows keep the search small
    assume (backoff_base != '0 && backoff_base <= 8'd2);
    assume (dat_port_hdr.addr < LINES && rsp_hdr.addr < LINES);
    for (int b = 0; b < NUM_BANKS; b++) assume (p2_evt[b].addr < LINES);
    for (int r = 0; r < NUM_RAC; r++) assume (fin_addr[r] < LINES);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (p2_valid[b] && p2_evt[b].kind == EVT_MISS) begin
        assume (!live[p2_evt[b].trk] && !pending[p2_evt[b].trk]);
        for (int r = 0; r < NUM_RAC; r++) begin
          if (live[r] || pending[r]) assume (state.addr[r] != p2_evt[b].addr || !live[r]);
        end
        for (int o = 0; o < NUM_BANKS; o++) begin
          if (o != b && p2_valid[o] && p2_evt[o].kind == EVT_MISS)
            assume (p2_evt[o].trk != p2_evt[b].trk && p2_evt[o].addr != p2_evt[b].addr);
          if (ev_valid_q[o] && ev_q[o].kind == EVT_MISS) assume (ev_q[o].addr != p2_evt[b].addr);
        end
      end
    end
    // the fill engine takes an owner that has its answer and hands back only what it took
    if (direct_go) assume (ans.dat_take && ans.dat_fast);
    if (own_go) assume (state.st[own_r] == R_DATA && !fin_active[own_r]);
    if (fill_fire) assume (state.st[fill_r] == R_FILL);
  end

  // at most one live entry per line
  logic line_twice;

  always_comb begin
    line_twice = 1'b0;
    for (int s = 0; s < NUM_RAC; s++) begin
      if (rac_idx_t'(s) != watch && live[watch] && live[s] && state.addr[watch] == state.addr[s])
        line_twice = 1'b1;
    end
    if (started_q && rst_n) assert (!line_twice);
  end

  // an answer acts at most once per attempt
  logic act;
  logic acted_q;
  logic [GEN_W+ATTEMPT_W-1:0] acted_tag_q;

  always_comb begin
    act = (ans.dat_take && ans.dat_hot[watch]) ||
        ((ans.rsp_nack || ans.rsp_grant) && ans.rsp_hot[watch]);
    if (started_q && rst_n && act && acted_q)
      assert (acted_tag_q != {state.gen[watch], state.attempt[watch]});
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acted_q <= 1'b0;
    end else if (act) begin
      acted_q <= 1'b1;
      acted_tag_q <= {state.gen[watch], state.attempt[watch]};
    end
  end

  // A Nacked entry is ready to send its retry within the window it was
  // drawn from, with the base of the Nack's cycle.
  logic [7:0] base_q;
  logic [DELAY_W-1:0] window_q;
  logic [DELAY_W-1:0] waited_q;
  logic [DELAY_W-1:0] moved_window_q;
  logic backoff_seen_q;
  logic nack_act;

  assign nack_act = ans.rsp_nack && ans.rsp_hot[watch];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited_q <= '0;
      backoff_seen_q <= 1'b0;
    end else begin
      if (nack_act) base_q <= backoff_base;
      if (state.st[watch] == R_BACKOFF) waited_q <= waited_q + 1'b1;
      else waited_q <= '0;
      if (state.st[watch] == R_BACKOFF && waited_q == '0) begin
        window_q <= retry_window(base_q, state.attempt[watch], state.esc[watch]);
        moved_window_q <= retry_window(backoff_base, state.attempt[watch], state.esc[watch]);
      end
      if (state.st[watch] == R_BACKOFF) backoff_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_n && state.st[watch] == R_BACKOFF && waited_q != '0)
      assert (waited_q < window_q);
  end

  // With the port ready and the entry not held by its previous request, the
  // retry leaves within the window plus one turn of the send arbiter.
  logic retry_pending_q;
  logic retry_clean_q;
  logic [DELAY_W:0] since_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_pending_q <= 1'b0;
      retry_clean_q <= 1'b0;
      since_q <= '0;
    end else if (nack_act) begin
      retry_pending_q <= 1'b1;
      retry_clean_q <= 1'b1;
      since_q <= '0;
    end else if (retry_pending_q) begin
      if (req_out.valid && req_out.ready && u_req.req_hot[watch]) retry_pending_q <= 1'b0;
      if (!req_ready || fin_busy[watch]) retry_clean_q <= 1'b0;
      since_q <= since_q + 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_n && retry_pending_q && retry_clean_q && waited_q == '0 &&
        state.st[watch] != R_BACKOFF)
      assert (since_q < (DELAY_W + 1)'(window_q) + (DELAY_W + 1)'(NUM_RAC) + 1'b1);
  end

  // a retry of an escalated request is escalated, whatever ESC_THRESHOLD does
  logic watch_req;
  logic sent_esc_q;
  logic [GEN_W-1:0] sent_gen_q;
  logic esc_changed_q;

  assign watch_req = req_out.valid && req_out.hdr.tag.entry == watch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_esc_q <= 1'b0;
      esc_changed_q <= 1'b0;
    end else begin
      if (watch_req && req_out.ready) begin
        sent_esc_q <= req_out.hdr.tag.escalated;
        sent_gen_q <= req_out.hdr.tag.gen;
      end
      if (sent_esc_q && esc_threshold != '0) esc_changed_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_n && watch_req && req_out.hdr.tag.attempt != '0 && sent_esc_q &&
        sent_gen_q == req_out.hdr.tag.gen)
      assert (req_out.hdr.tag.escalated);
  end

  // A first attempt is offered only once the entry's previous fill is done
  // and its readers are served. An offer the port did not take is held.
  logic held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) held_q <= 1'b0;
    else held_q <= req_out.valid && !req_ready;
  end

  always_comb begin
    if (started_q && rst_n && req_out.valid && !held_q && req_out.hdr.tag.attempt == '0)
      assert (!fin_busy[req_out.hdr.tag.entry]);
  end

  // The direct path never takes an answer while the entry still keeps the
  // record of its previous fill, so the record is not overwritten.
  logic [NUM_RAC-1:0] fin_active_q;

  always_ff @(posedge clk) fin_active_q <= fin_active;

  always_comb begin
    if (started_q && rst_n && ans.dat_take && ans.dat_fast)
      assert ((ans.dat_hot & fin_active_q) == '0);
  end

  // an answer that is taken carries the tag of the current request, whatever the record holds
  always_comb begin
    if (started_q && rst_n && ans.dat_take && ans.dat_hot[watch]) begin
      assert (state.st[watch] == R_WAIT);
      assert (dat_in.hdr.tag.gen == state.gen[watch] &&
              dat_in.hdr.tag.attempt == state.attempt[watch] &&
              dat_in.hdr.addr == state.addr[watch]);
    end
    if (started_q && rst_n && (ans.rsp_nack || ans.rsp_grant) && ans.rsp_hot[watch]) begin
      assert (state.st[watch] == R_WAIT);
      assert (rsp_in.hdr.tag.gen == state.gen[watch] &&
              rsp_in.hdr.tag.attempt == state.attempt[watch] &&
              rsp_in.hdr.addr == state.addr[watch]);
    end
  end

  // covers: the cases each assertion is about do happen
  always_comb begin
    if (started_q && rst_n) begin
      cover (act && acted_q);
      cover (live[watch] && live != rac_hot(watch));
      cover (backoff_seen_q && state.st[watch] == R_WAIT);
      cover (retry_pending_q && retry_clean_q && since_q >= (DELAY_W + 1)'(window_q));
      cover (watch_req && req_out.hdr.tag.attempt != '0 && sent_esc_q && esc_changed_q);
      cover (state.st[watch] == R_BACKOFF && waited_q != '0 && waited_q >= moved_window_q);
      cover (watch_req && req_out.ready && req_out.hdr.tag.attempt == '0 && fin_active[watch]);
      cover (ans.dat_take && ans.dat_hot[watch] && fin_active_q[watch]);
      cover (dat_in.valid && dat_in.hdr.tag.entry == watch && state.st[watch] == R_WAIT &&
             fin_active[watch] && fin_gen[watch] != state.gen[watch] &&
             dat_in.hdr.tag.gen == fin_gen[watch] && dat_in.hdr.addr == fin_addr[watch]);
    end
  end

endmodule
