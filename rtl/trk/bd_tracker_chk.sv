module bd_tracker_chk
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input trk_entry_t entries[NUM_TRK],
    input trk_entry_ctl_t ctl[NUM_TRK],
    input logic [NUM_BANKS-1:0] replay_valid,
    input pass_t replay_data[NUM_BANKS],
    input logic [NUM_BANKS-1:0] replay_ready,
    input logic [NUM_BANKS-1:0] done_valid,
    input pass_t done_data[NUM_BANKS],
    input logic [NUM_BANKS-1:0] done_ready,
    input logic [NUM_CORES-1:0] snp_valid,
    input snoop_t snp_data[NUM_CORES],
    input logic [NUM_CORES-1:0] snp_ready,
    input logic [NUM_CORES-1:0] srsp_valid,
    input logic [NUM_CORES-1:0] srsp_ready,
    input logic [NUM_FWD-1:0] fwd_waiting_q,
    input logic [NUM_FWD-1:0] fwd_wake_q
);

  // pass and snoop handshakes, each compared with a copy taken at the previous edge
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    pass_t replay_prev;
    pass_t done_prev;
    logic  replay_stall;
    logic  done_stall;

    always_ff @(posedge clk) begin
      replay_prev <= replay_data[b];
      done_prev <= done_data[b];
      replay_stall <= rst_n && replay_valid[b] && !replay_ready[b];
      done_stall <= rst_n && done_valid[b] && !done_ready[b];
    end

    a_replay_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        replay_stall |-> replay_valid[b] && replay_data[b] == replay_prev)
    else $error("replay %0d changed while stalled: %p then %p", b, replay_prev, replay_data[b]);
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
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    snoop_t snoop_prev;
    logic   snoop_stall;

    always_ff @(posedge clk) begin
      snoop_prev  <= snp_data[c];
      snoop_stall <= rst_n && snp_valid[c] && !snp_ready[c];
    end

    a_snp_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        snoop_stall |-> snp_valid[c] && snp_data[c] == snoop_prev);
    a_snp_core :
    assert property (@(posedge clk) disable iff (!rst_n)
        snp_valid[c] |-> snp_data[c].core == core_t'(c) && !snp_data[c].tag[SNP_TAG_FWD_BIT]);
    a_srsp_ready :
    assert property (@(posedge clk) disable iff (!rst_n) !srsp_ready[c] |-> srsp_valid[c]);
  end

  // entry invariants
  for (genvar e = 0; e < NUM_TRK; e++) begin : g_entry
    a_alloc_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctl[e].alloc |-> entries[e].state == TRK_IDLE);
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
    a_merged_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        entries[e].state == TRK_MERGED |-> entries[entries[e].merge_owner].state == TRK_MISS);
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
        ctl[e].evt_hit && ctl[e].evt.kind == EVT_FILL_DONE |-> entries[e].state == TRK_MISS);
    a_evict_done_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctl[e].evt_hit && ctl[e].evt.kind == EVT_EVICT_DONE |-> entries[e].vstate == VIC_WAIT);
    a_release_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        entries[e].state == TRK_RELEASE |-> entries[e].release_main || entries[e].release_victim);
  end

  // a forward is woken only from the wait list or straight from its wait result
  for (genvar f = 0; f < NUM_FWD; f++) begin : g_fwd
    a_wake_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) fwd_wake_q[f] |-> !fwd_waiting_q[f]);
  end

endmodule

bind bd_tracker bd_tracker_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .entries(entries),
    .ctl(ctl),
    .replay_valid(replay_valid),
    .replay_data(replay_data),
    .replay_ready(replay_ready),
    .done_valid(done_valid),
    .done_data(done_data),
    .done_ready(done_ready),
    .snp_valid(snp_valid),
    .snp_data(snp_data),
    .snp_ready(snp_ready),
    .srsp_valid(srsp_valid),
    .srsp_ready(srsp_ready),
    .fwd_waiting_q(fwd_waiting_q),
    .fwd_wake_q(fwd_wake_q)
);
