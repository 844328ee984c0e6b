module bd_tracker_chk
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input trk_entry_t entries[NUM_TRK],
    input trk_entry_ctl_t ctl[NUM_TRK],
    input logic [NUM_BANKS-1:0] replay_valid,
    input pass_ctl_t replay_data[NUM_BANKS],
    input logic [NUM_BANKS-1:0] replay_ready,
    input core_vec_t rsp_full_q,
    input logic [NUM_BANKS-1:0] done_valid,
    input pass_ctl_t done_data[NUM_BANKS],
    input logic [NUM_BANKS-1:0] done_ready,
    input core_vec_t given_back,
    input logic [NUM_CORES-1:0] snp_valid,
    input snoop_t snp_data[NUM_CORES],
    input logic [NUM_CORES-1:0] snp_ready,
    input logic [NUM_CORES-1:0] srsp_valid,
    input srsp_ctl_t srsp_data[NUM_CORES],
    input logic [NUM_CORES-1:0] srsp_ready,
    input logic data_write,
    input trk_idx_t data_entry,
    input core_t data_core,
    input logic [NUM_BANKS-1:0] evt_valid,
    input bank_evt_t evt_data[NUM_BANKS],
    input logic [NUM_SLOTS-1:0] insert[NUM_BANKS],
    input logic [NUM_TRK-1:0] handoff_bank[NUM_BANKS],
    input logic [NUM_FWD-1:0] fwd_waiting_q,
    input logic [NUM_FWD-1:0] fwd_wake_q
);

  // wait order: a stamp per entry at its first wait, lower bank first within a cycle
  longint stamp_q[NUM_TRK];
  longint stamp_count_q;

  always_ff @(posedge clk) begin
    longint count;
    count = stamp_count_q;
    if (!rst_n) begin
      count = 0;
      for (int e = 0; e < NUM_TRK; e++) stamp_q[e] <= 0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int e = 0; e < NUM_TRK; e++) begin
          if (insert[b][e]) begin
            stamp_q[e] <= count;
            count++;
          end
        end
      end
    end
    stamp_count_q <= count;
  end

  // waiters ahead of a woken one
  logic [NUM_TRK-1:0] woken;
  logic [NUM_TRK-1:0] first_waiter;
  int other_waiters[NUM_TRK];

  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      first_waiter[e]  = 1'b1;
      other_waiters[e] = 0;
      for (int f = 0; f < NUM_TRK && woken[e]; f++) begin
        if (f != e && entries[f].state == TRK_WAIT_LINE && entries[f].addr == entries[e].addr) begin
          other_waiters[e]++;
          if (stamp_q[f] < stamp_q[e]) first_waiter[e] = 1'b0;
        end
      end
    end
  end

  // pass and snoop handshakes, each compared with a copy taken at the previous edge
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    pass_ctl_t replay_prev;
    pass_ctl_t done_prev;
    logic replay_stall;
    logic replay_full;
    logic done_stall;
    logic done_full;

    always_ff @(posedge clk) begin
      replay_prev <= replay_data[b];
      done_prev <= done_data[b];
      // a replay of a core whose buffer is full may go back to its entry
      replay_stall <= rst_n && replay_valid[b] && !replay_ready[b] &&
          !rsp_full_q[replay_data[b].trk[TRK_W-1-:CORE_W]];
      replay_full <= rst_n && replay_valid[b] && !replay_ready[b] &&
          rsp_full_q[replay_data[b].trk[TRK_W-1-:CORE_W]];
      // and so may a completion that needs a line
      done_stall <= rst_n && done_valid[b] && !done_ready[b] &&
          !(done_data[b].kind == PASS_SNPDONE && rsp_full_q[done_data[b].trk[TRK_W-1-:CORE_W]]);
      done_full <= rst_n && done_valid[b] && !done_ready[b] &&
          done_data[b].kind == PASS_SNPDONE && rsp_full_q[done_data[b].trk[TRK_W-1-:CORE_W]];
    end

    a_replay_gives_way :
    assert property (@(posedge clk) disable iff (!rst_n)
        replay_full |-> !replay_valid[b] || replay_data[b].trk != replay_prev.trk);

    a_replay_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        replay_stall |-> replay_valid[b] && replay_data[b] == replay_prev)
    else $error("replay %0d changed while stalled: %p then %p", b, replay_prev, replay_data[b]);
    a_done_gives_way :
    assert property (@(posedge clk) disable iff (!rst_n)
        done_full |-> !done_valid[b] || done_data[b].trk != done_prev.trk);
    a_done_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        done_stall |-> done_valid[b] && done_data[b] == done_prev);
    a_replay_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        replay_valid[b] |-> replay_data[b].kind == PASS_REQ && replay_data[b].replay);
    a_replay_bank :
    assert property (@(posedge clk) disable iff (!rst_n) replay_valid[b] |-> addr_bank(
        replay_data[b].addr
    ) == bank_t'(b));
    a_done_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        done_valid[b] |-> done_data[b].kind inside {PASS_SNPDONE, PASS_EVICT});
    a_done_bank :
    assert property (@(posedge clk) disable iff (!rst_n) done_valid[b] |-> addr_bank(
        done_data[b].addr
    ) == bank_t'(b));
    // The tracker takes an entry's events only from the bank of its line. A fill
    // whose owner has freed may end after the entry took a request for another bank.
    a_evt_home :
    assert property (@(posedge clk) disable iff (!rst_n)
        evt_valid[b] && evt_data[b].kind inside {EVT_GRANT, EVT_WAIT, EVT_MERGE, EVT_SNOOP,
                                                 EVT_MISS, EVT_EVICT_DONE, EVT_FILL_DONE,
                                                 EVT_RETRY} |->
        entries[evt_data[b].trk].bank == bank_t'(b) ||
        (evt_data[b].kind == EVT_FILL_DONE && entries[evt_data[b].trk].rel_fill_wait &&
         entries[evt_data[b].trk].rel_addr == evt_data[b].addr));
    // the release engines compare each line only with the engine of its bank
    a_release_line_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        evt_valid[b] && evt_data[b].kind inside {EVT_FWD_RESULT, EVT_MISS} |->
        addr_bank(
        evt_data[b].addr
    ) == bank_t'(b));
  end

  // A response is checked from the tracker's intake register, which takes it at the
  // handshake and lets it go in a cycle in which it is ready again.
  logic [NUM_CORES-1:0] intake_q;
  srsp_ctl_t intake_msg_q[NUM_CORES];
  logic [NUM_CORES-1:0] intake_leave;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    snoop_t snoop_prev;
    logic   snoop_stall;

    always_ff @(posedge clk) begin
      snoop_prev  <= snp_data[c];
      snoop_stall <= rst_n && snp_valid[c] && !snp_ready[c];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        intake_q[c] <= 1'b0;
      end else if (srsp_valid[c] && srsp_ready[c]) begin
        intake_q[c] <= 1'b1;
        intake_msg_q[c] <= srsp_data[c];
      end else if (srsp_ready[c]) begin
        intake_q[c] <= 1'b0;
      end
    end

    assign intake_leave[c] = intake_q[c] && srsp_ready[c];

    a_snp_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        snoop_stall |-> snp_valid[c] && snp_data[c] == snoop_prev);
    a_snp_core :
    assert property (@(posedge clk) disable iff (!rst_n)
        snp_valid[c] |-> snp_data[c].core == core_t'(c) && !snp_data[c].tag[SNP_TAG_FWD_BIT]);
    a_srsp_ready :
    assert property (@(posedge clk) disable iff (!rst_n) !srsp_ready[c] |-> intake_q[c]);
  end

  // the snoop data buffer writes a line only for a response with data that counts
  a_data_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_write |->
      ctl[data_entry].snp_count[data_core] && intake_leave[data_core] &&
      intake_msg_q[data_core].op == SRSP_SNPACKDATA);

  // a core held at ingress has a replay or completion waiting to be taken
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_given_back
    logic waiting;

    always_comb begin
      waiting = 1'b0;
      for (int i = 0; i < (1 << TXN_ID_W); i++) begin
        waiting = waiting || (entries[c*(1<<TXN_ID_W)+i].state inside
            {TRK_REPLAY, TRK_QUEUED, TRK_SNOOP, TRK_SNP_OFFER});
      end
    end

    a_given_back_waits :
    assert property (@(posedge clk) disable iff (!rst_n) given_back[c] |-> waiting);
  end

  // entry invariants; that a line has one lock holder is checked by bd_trk_lock_chk
  for (genvar e = 0; e < NUM_TRK; e++) begin : g_entry
    logic snoop_start;
    logic victim_start;
    core_vec_t expect_q;
    core_vec_t answered_q;
    core_vec_t answers;

    // the woken waiter is the one that waited first on the line
    always_comb begin
      woken[e] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) woken[e] = woken[e] || handoff_bank[b][e];
    end

    a_wait_order :
    assert property (@(posedge clk) disable iff (!rst_n) woken[e] |-> first_waiter[e]);

    // the pending vector empties exactly when every snooped core has answered
    assign snoop_start = ctl[e].evt_hit && ctl[e].evt.kind == EVT_SNOOP &&
        entries[e].state inside {TRK_QUEUED, TRK_SNP_DONE};
    assign victim_start = ctl[e].evt_hit && ctl[e].evt.kind == EVT_MISS &&
        entries[e].state inside {TRK_QUEUED, TRK_SNP_DONE} && ctl[e].evt.victim_valid &&
        ctl[e].evt.victim_sharers != '0;

    always_comb begin
      for (int c = 0; c < NUM_CORES; c++) begin
        answers[c] = intake_leave[c] && expect_q[c] && !answered_q[c] &&
            (intake_msg_q[c].op inside {SRSP_SNPACK, SRSP_SNPACKDATA}) &&
            !intake_msg_q[c].tag[SNP_TAG_FWD_BIT] &&
            intake_msg_q[c].tag[TRK_W-1:0] == trk_idx_t'(e) &&
            intake_msg_q[c].addr == snoop_addr(entries[e].snp_victim, entries[e].victim_addr,
                                               entries[e].addr);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        expect_q   <= '0;
        answered_q <= '0;
      end else if (snoop_start || victim_start) begin
        expect_q   <= snoop_start ? ctl[e].evt.cores : ctl[e].evt.victim_sharers;
        answered_q <= '0;
      end else begin
        answered_q <= answered_q | answers;
      end
    end

    a_pending_answers :
    assert property (@(posedge clk) disable iff (!rst_n)
        entries[e].state == TRK_SNOOP || entries[e].vstate == VIC_SNOOP |->
        entries[e].pending == (expect_q & ~answered_q));
    a_count_answers :
    assert property (@(posedge clk) disable iff (!rst_n) ctl[e].snp_count == answers);

    // a request may take an entry in the cycle its GrantAck is taken
    a_alloc_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctl[e].alloc |->
        entries[e].state == TRK_IDLE ||
        (ctl[e].grant_ack && entries[e].state inside {TRK_GRANTED, TRK_MISS, TRK_MERGED}));
    a_unsent_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        (entries[e].unsent & ~entries[e].pending) == '0);
    a_pending_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        entries[e].pending != '0 |->
        entries[e].state == TRK_SNOOP || entries[e].vstate == VIC_SNOOP);
    a_victim_missing :
    assert property (@(posedge clk) disable iff (!rst_n)
        entries[e].vstate != VIC_NONE |-> entries[e].state == TRK_MISS);
    // an owner answered by the RAC may have freed, and then its record waits for the fill
    a_merged_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        entries[e].state == TRK_MERGED |->
        (entries[entries[e].merge_owner].state == TRK_MISS &&
         entries[entries[e].merge_owner].addr == entries[e].addr) ||
        (entries[entries[e].merge_owner].release_main &&
         entries[entries[e].merge_owner].rel_fill_wait &&
         entries[entries[e].merge_owner].rel_addr == entries[e].addr));
    a_reserved_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        entries[e].reserved |->
        entries[e].state inside {TRK_QUEUED, TRK_REPLAY, TRK_WAIT_WBB, TRK_WAIT_RETRY});
    a_grant_from_decode :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctl[e].evt_hit && ctl[e].evt.kind == EVT_GRANT |->
        entries[e].state inside {TRK_QUEUED, TRK_SNP_DONE});
    a_fill_missing :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctl[e].evt_hit && ctl[e].evt.kind == EVT_FILL_DONE |->
        (entries[e].state == TRK_MISS && entries[e].addr == ctl[e].evt.addr) ||
        (entries[e].release_main && entries[e].rel_fill_wait &&
         entries[e].rel_addr == ctl[e].evt.addr));
    a_fill_wait_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        entries[e].rel_fill_wait |-> entries[e].release_main);
    a_evict_done_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctl[e].evt_hit && ctl[e].evt.kind == EVT_EVICT_DONE |-> entries[e].vstate == VIC_WAIT);
    // an entry keeps one release record, so a new one starts only once the last is handed on
    a_record_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ctl[e].grant_ack && entries[e].state inside {TRK_GRANTED, TRK_MISS, TRK_MERGED}) ||
        (ctl[e].evt_hit && ctl[e].evt.kind == EVT_WAIT && entries[e].state == TRK_SNP_DONE) |->
        !entries[e].release_main);
    a_victim_bank :
    assert property (@(posedge clk) disable iff (!rst_n) holds_victim(
        entries[e].vstate, entries[e].release_victim
    ) |-> addr_bank(
        entries[e].victim_addr
    ) == entries[e].bank);
    a_idle_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        entries[e].state == TRK_IDLE |-> entries[e].vstate == VIC_NONE && !entries[e].reserved);
  end

  // a forward is woken only from the wait list or straight from its wait result
  for (genvar f = 0; f < NUM_FWD; f++) begin : g_fwd
    a_wake_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) fwd_wake_q[f] |-> !fwd_waiting_q[f]);
  end

  // how often the properties above met their deepest case
  longint ordered_wakes;
  longint snoops_emptied;
  longint served_acks;

  always_ff @(posedge clk) begin
    longint ordered;
    longint emptied;
    longint early;
    ordered = 0;
    emptied = 0;
    early   = 0;
    for (int e = 0; e < NUM_TRK; e++) begin
      if (woken[e] && other_waiters[e] > 0) ordered++;
      if ($countones(
              entries[e].snooped
          ) > 1 && entries[e].pending != '0 && (entries[e].pending & ~ctl[e].snp_count) == '0)
        emptied++;
      if (ctl[e].grant_ack && entries[e].state inside {TRK_MISS, TRK_MERGED}) early++;
    end
    if (!rst_n) begin
      ordered_wakes  <= 0;
      snoops_emptied <= 0;
      served_acks    <= 0;
    end else begin
      ordered_wakes  <= ordered_wakes + ordered;
      snoops_emptied <= snoops_emptied + emptied;
      served_acks    <= served_acks + early;
    end
  end

  final
    $display(
        "tracker checker: %0d wakes ahead of other waiters, %0d snoops emptied, %0d GrantAcks before the fill",
        ordered_wakes,
        snoops_emptied,
        served_acks
    );

endmodule

bind bd_tracker bd_tracker_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .entries(entries),
    .ctl(ctl),
    .replay_valid(replay_valid),
    .replay_data(replay_data),
    .replay_ready(replay_ready),
    .rsp_full_q(rsp_full_q),
    .done_valid(done_valid),
    .done_data(done_data),
    .done_ready(done_ready),
    .given_back(alloc.given_back),
    .snp_valid(snp_valid),
    .snp_data(snp_out),
    .snp_ready(snp_ready),
    .srsp_valid(srsp_valid),
    .srsp_data(srsp_data),
    .srsp_ready(srsp_ready),
    .data_write(data_write),
    .data_entry(data_entry),
    .data_core(data_core),
    .evt_valid(evt_valid),
    .evt_data(evt_data),
    .insert(insert),
    .handoff_bank(handoff_bank),
    .fwd_waiting_q(fwd_waiting_q),
    .fwd_wake_q(fwd_wake_q)
);
