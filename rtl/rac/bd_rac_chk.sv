module bd_rac_chk
  import bd_pkg::*;
  import bd_rac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ev_valid[NUM_BANKS],
    input bank_evt_t ev[NUM_BANKS],
    input logic [NUM_BANKS-1:0] fill_valid,
    input logic fill_ready[NUM_BANKS],
    input pass_t fill_pass[NUM_BANKS],
    input logic req_valid,
    input logic req_ready,
    input fab_hdr_t req_hdr,
    input logic ub_valid,
    input logic ub_ready,
    input fab_hdr_t ub_hdr,
    input logic rsp_in_ready,
    input logic dat_in_ready,
    input logic rsv_valid,
    input logic rsv_grant,
    input logic wr_valid,
    input trk_idx_t wr_trk,
    input logic [NUM_RAC-1:0] rac_filling,
    input logic [NUM_RAC-1:0] merge_closed,
    input logic unblock_sent,
    input rac_idx_t unblock_entry,
    input logic err_dat_valid,
    input err_rec_t err_dat_rec,
    input logic err_rsp_valid,
    input err_rec_t err_rsp_rec,
    input rac_state_e st[NUM_RAC],
    input line_addr_t [NUM_RAC-1:0] addr,
    input logic [NUM_RAC-1:0][GEN_W-1:0] gen,
    input logic [NUM_RAC-1:0][ATTEMPT_W-1:0] attempt,
    input logic [NUM_RAC-1:0] esc,
    input logic [7:0] backoff_base,
    input logic dat_take,
    input logic [NUM_RAC-1:0] dat_hot,
    input logic rsp_act,
    input logic rsp_nack,
    input logic [NUM_RAC-1:0] rsp_hot
);

  // fill passes seen installed, per entry, so an Unblock can be matched to one
  logic [NUM_RAC-1:0] filled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) filled_q <= '0;
    else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_valid[b] && ev[b].kind == EVT_FILL_DONE) filled_q[ev[b].rac] <= 1'b1;
      end
      if (ub_valid && ub_ready) filled_q[ub_hdr.tag.entry] <= 1'b0;
    end
  end

  // victims seen out on the event buses, kept apart from the unit's own flags
  logic [NUM_RAC-1:0] out_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) out_seen_q <= '0;
    else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_valid[b] && ev[b].kind == EVT_EVICT_DONE) out_seen_q[ev[b].rac] <= 1'b1;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_valid[b] && ev[b].kind == EVT_MISS) out_seen_q[ev[b].trk] <= !ev[b].victim_valid;
      end
    end
  end

  // offers hold until taken
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req_hdr
  ));

  a_ub_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ub_valid && !ub_ready |=> ub_valid && $stable(
      ub_hdr
  ));

  // The passes are copied to a packed array declared here, outside the generate block.
  // The coverage simulator does not build $stable of an element of an unpacked array,
  // and it gives every instance one $stable history of a signal declared in the block.
  pass_t [NUM_BANKS-1:0] bank_pass;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_fill
    assign bank_pass[b] = fill_pass[b];

    a_fill_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid[b] && !fill_ready[b] |=> fill_valid[b] && $stable(
        bank_pass[b]
    ));

    a_fill_bank :
    assert property (@(posedge clk) disable iff (!rst_n) fill_valid[b] |-> addr_bank(
        fill_pass[b].addr
    ) == BANK_W'(b));

    // a fill writes the way its victim held, so it waits until the victim is out
    a_fill_after_victim :
    assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid[b] |-> out_seen_q[fill_pass[b].rac]);
  end

  // a retry goes ahead of every miss, unless the port still holds an earlier offer
  logic held_q;
  logic [NUM_RAC-1:0] retry_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) held_q <= 1'b0;
    else held_q <= req_valid && !req_ready;
  end

  always_comb begin
    for (int r = 0; r < NUM_RAC; r++) retry_ready[r] = st[r] == R_RETRY;
  end

  a_retry_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !held_q && retry_ready != '0 |-> retry_ready[req_hdr.tag.entry]);

  // the retry of an escalated request is escalated
  logic [NUM_RAC-1:0] sent_esc_q;
  logic [NUM_RAC-1:0][GEN_W-1:0] sent_gen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_esc_q <= '0;
      sent_gen_q <= '0;
    end else if (req_valid && req_ready) begin
      sent_esc_q[req_hdr.tag.entry] <= req_hdr.tag.escalated;
      sent_gen_q[req_hdr.tag.entry] <= req_hdr.tag.gen;
    end
  end

  a_esc_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_hdr.tag.attempt != '0 && sent_esc_q[req_hdr.tag.entry] &&
        sent_gen_q[req_hdr.tag.entry] == req_hdr.tag.gen |-> req_hdr.tag.escalated);

  c_esc_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_ready && req_hdr.tag.attempt != '0 && req_hdr.tag.escalated);

  // messages to the home
  a_req_home :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> req_hdr.dst == HOME_NODE && msg_vnet(
      req_hdr.msg_type
  ) == VNET_REQ);

  a_unblock_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    ub_valid |-> ub_hdr.msg_type == MSG_UNBLOCK && filled_q[ub_hdr.tag.entry]);

  // Every request of an entry ends in exactly one Unblock, and the
  // generation advances by one per request, so the Unblocks of an entry
  // carry consecutive generations.
  logic [NUM_RAC-1:0][GEN_W-1:0] ub_gen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) ub_gen_q <= '0;
    else if (ub_valid && ub_ready) ub_gen_q[ub_hdr.tag.entry] <= ub_hdr.tag.gen;
  end

  a_unblock_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    ub_valid |-> ub_hdr.tag.gen == ub_gen_q[ub_hdr.tag.entry] + 1'b1);

  // previous request of each entry: its fill until installed, its readers
  // until their lines are written, its record until the Unblock left the port
  logic [NUM_RAC-1:0] fill_open_q;
  logic [NUM_RAC-1:0] kept_q;
  logic [NUM_TRK-1:0] reader_open_q;
  rac_idx_t [NUM_TRK-1:0] reader_owner_q;
  logic [NUM_TRK-1:0][GEN_W-1:0] reader_gen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_open_q <= '0;
      kept_q <= '0;
      reader_open_q <= '0;
      reader_owner_q <= '0;
      reader_gen_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_valid[b] && ev[b].kind == EVT_FILL_DONE) fill_open_q[ev[b].rac] <= 1'b0;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (fill_valid[b]) fill_open_q[fill_pass[b].rac] <= 1'b1;
      end

      if (unblock_sent) kept_q[unblock_entry] <= 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (fill_valid[b] && fill_ready[b]) kept_q[fill_pass[b].rac] <= 1'b1;
      end

      if (wr_valid) reader_open_q[wr_trk] <= 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_valid[b] && ev[b].kind == EVT_MERGE && !merge_closed[ev[b].owner]) begin
          reader_open_q[ev[b].trk] <= 1'b1;
          reader_owner_q[ev[b].trk] <= rac_idx_t'(ev[b].owner);
          reader_gen_q[ev[b].trk] <= gen[ev[b].owner];
        end
      end
    end
  end

  // A reader whose line is written in the cycle of the request was read
  // from the line buffer before, so it no longer holds the request back.
  logic reader_waits;

  always_comb begin
    reader_waits = 1'b0;
    for (int t = 0; t < NUM_TRK; t++) begin
      if (reader_open_q[t] && reader_owner_q[t] == req_hdr.tag.entry &&
          reader_gen_q[t] != req_hdr.tag.gen && !(wr_valid && wr_trk == trk_idx_t'(t)))
        reader_waits = 1'b1;
    end
  end

  // the next request waits for the previous fill and its readers, not for the Unblock
  a_req_after_serve :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_hdr.tag.attempt == '0 |-> !fill_open_q[req_hdr.tag.entry] && !reader_waits);

  // no fill of an entry while the record of its previous fill is kept
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_kept
    a_fill_after_unblock :
    assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid[b] |-> !kept_q[fill_pass[b].rac]);
  end

  c_req_ahead_of_unblock :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_ready && req_hdr.tag.attempt == '0 && kept_q[req_hdr.tag.entry]);

  c_answer_waits_for_unblock :
  cover property (@(posedge clk) disable iff (!rst_n) dat_take && (dat_hot & kept_q) != '0);

  // inbound answers are always sunk
  a_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_in_ready && dat_in_ready);

  a_rsv_one_shot :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_grant |-> rsv_valid);

  a_wr_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(wr_valid));

  a_filling_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rac_filling));


  // at most one live entry per line
  logic [NUM_RAC-1:0] live;
  logic line_twice;

  always_comb begin
    line_twice = 1'b0;
    for (int r = 0; r < NUM_RAC; r++) live[r] = st[r] != R_IDLE;
    for (int r = 0; r < NUM_RAC; r++) begin
      for (int s = r + 1; s < NUM_RAC; s++) begin
        if (live[r] && live[s] && addr[r] == addr[s]) line_twice = 1'b1;
      end
    end
  end

  a_one_entry_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice);

  c_two_entries_live :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(live) >= 2);

  // an answer acts at most once per attempt: the tag an entry acted on last
  // must have changed before it acts again
  logic [NUM_RAC-1:0] acted_q;
  logic [NUM_RAC-1:0][GEN_W+ATTEMPT_W-1:0] acted_tag_q;
  logic [NUM_RAC-1:0] act;
  logic act_twice;

  always_comb begin
    act_twice = 1'b0;
    for (int r = 0; r < NUM_RAC; r++) begin
      act[r] = (dat_take && dat_hot[r]) || (rsp_act && rsp_hot[r]);
      if (act[r] && acted_q[r] && acted_tag_q[r] == {gen[r], attempt[r]}) act_twice = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acted_q <= '0;
      acted_tag_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RAC; r++) begin
        if (act[r]) begin
          acted_q[r] <= 1'b1;
          acted_tag_q[r] <= {gen[r], attempt[r]};
        end
      end
    end
  end

  a_act_once :
  assert property (@(posedge clk) disable iff (!rst_n) !act_twice);

  c_act_after_retry :
  cover property (@(posedge clk) disable iff (!rst_n) (act & acted_q) != '0);

  // A Nacked entry leaves its backoff within its window. BACKOFF_BASE may be
  // written at any time, so the base is taken in the cycle of the Nack, when
  // the delay is drawn, and not in the first backoff cycle.
  logic [NUM_RAC-1:0][7:0] base_q;
  logic [NUM_RAC-1:0][DELAY_W-1:0] window_q;
  logic [NUM_RAC-1:0][DELAY_W-1:0] waited_q;
  logic [NUM_RAC-1:0] late;
  logic backoff_late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q <= '0;
      window_q <= '0;
      waited_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RAC; r++) begin
        if (rsp_nack && rsp_hot[r]) base_q[r] <= backoff_base;
        if (st[r] == R_BACKOFF) waited_q[r] <= waited_q[r] + 1'b1;
        else waited_q[r] <= '0;
        if (st[r] == R_BACKOFF && waited_q[r] == '0)
          window_q[r] <= retry_window(base_q[r], attempt[r], esc[r]);
      end
    end
  end

  logic capped;

  always_comb begin
    capped = 1'b0;
    for (int r = 0; r < NUM_RAC; r++) begin
      late[r] = (st[r] == R_BACKOFF) && (waited_q[r] != '0) && (waited_q[r] >= window_q[r]);
      if (st[r] == R_BACKOFF && waited_q[r] == DELAY_W'(BACKOFF_CAP - 1)) capped = 1'b1;
    end
    backoff_late = late != '0;
  end

  a_retry_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) !backoff_late);

  c_capped_window :
  cover property (@(posedge clk) disable iff (!rst_n) capped);

  a_err_dat_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_dat_valid |-> err_dat_rec.source == ERR_SRC_RAC && err_dat_rec.syndrome != SYN_NONE);

  a_err_rsp_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_rsp_valid |-> err_rsp_rec.source == ERR_SRC_RAC && err_rsp_rec.syndrome != SYN_NONE);

endmodule

bind bd_rac bd_rac_chk u_bd_rac_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ev_valid(ev_valid),
    .ev(ev),
    .fill_valid(fill_valid),
    .fill_ready(fill_ready),
    .fill_pass(fill_pass),
    .req_valid(req_out.valid),
    .req_ready(req_out.ready),
    .req_hdr(req_out.hdr),
    .ub_valid(rsp_out.valid),
    .ub_ready(rsp_out.ready),
    .ub_hdr(rsp_out.hdr),
    .rsp_in_ready(rsp_in.ready),
    .dat_in_ready(dat_in.ready),
    .rsv_valid(rsp.rsv_valid),
    .rsv_grant(rsp.rsv_grant),
    .wr_valid(rsp.wr_valid),
    .wr_trk({rsp.wr_core, rsp.wr_line.id}),
    .rac_filling(wake.rac_filling),
    .merge_closed(wake.rac_merge_closed),
    .unblock_sent(line_hold.unblock_sent),
    .unblock_entry(line_hold.unblock_entry),
    .err_dat_valid(err_dat.valid),
    .err_dat_rec(err_dat.rec),
    .err_rsp_valid(err_rsp.valid),
    .err_rsp_rec(err_rsp.rec),
    .st(state.st),
    .addr(state.addr),
    .gen(state.gen),
    .attempt(state.attempt),
    .esc(state.esc),
    .backoff_base(cfg.backoff_base),
    .dat_take(ans.dat_take),
    .dat_hot(ans.dat_hot),
    .rsp_act(ans.rsp_nack || ans.rsp_grant),
    .rsp_nack(ans.rsp_nack),
    .rsp_hot(ans.rsp_hot)
);
