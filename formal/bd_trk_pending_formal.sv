module bd_trk_pending_formal
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input trk_entry_ctl_t ctl
);

  trk_entry_t entry;

  bd_trk_entry u_entry (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl),
      .entry(entry)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  // What the snoop queue and the response check guarantee: a snoop leaves only for a
  // core that still has one to send, and a response counts only for a core whose
  // snoop has left and that has not answered yet. The completion pass is picked only
  // once every answer is in. A request arrives only at an idle entry, or at one whose
  // GrantAck is taken in the same cycle. A GrantAck
  // reaches a missing or merged entry only once the RAC has served it, which is
  // after its victim is out, and only with the victim lock handed on.
  always_comb begin
    if (!started_q) assume (!rst_n);
    assume ((ctl.snp_load & ~entry.unsent) == '0);
    assume ((ctl.snp_count & ~(entry.pending & ~entry.unsent)) == '0);
    if (ctl.done_load)
      assume (entry.vstate == VIC_EVICT || (entry.state == TRK_SNOOP && entry.pending == '0));
    if (ctl.alloc)
      assume (entry.state == TRK_IDLE ||
              (ctl.grant_ack && entry.state inside {TRK_GRANTED, TRK_MISS, TRK_MERGED}));
    if (ctl.grant_ack && entry.state != TRK_GRANTED)
      assume (entry.vstate == VIC_NONE && !entry.release_victim);
    if (ctl.evt_hit && ctl.evt.kind == EVT_FILL_DONE)
      assume (entry.state == TRK_MISS && entry.vstate == VIC_NONE);
  end

  // reference: cores snooped in this round and cores that have answered
  logic decoding;
  logic snoop_start;
  logic victim_start;
  core_vec_t expect_q;
  core_vec_t answered_q;
  core_vec_t open_cores;

  assign decoding = entry.state inside {TRK_QUEUED, TRK_SNP_DONE};
  assign snoop_start = ctl.evt_hit && ctl.evt.kind == EVT_SNOOP && decoding;
  assign victim_start = ctl.evt_hit && ctl.evt.kind == EVT_MISS && decoding &&
      ctl.evt.victim_valid && ctl.evt.victim_sharers != '0;
  assign open_cores = expect_q & ~answered_q;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.alloc) begin
      expect_q   <= '0;
      answered_q <= '0;
    end else if (snoop_start || victim_start) begin
      expect_q   <= snoop_start ? ctl.evt.cores : ctl.evt.victim_sharers;
      answered_q <= '0;
    end else begin
      answered_q <= answered_q | ctl.snp_count;
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // the vector holds exactly the snooped cores that have not answered
      assert (entry.pending == open_cores);
      assert ((entry.unsent & ~entry.pending) == '0);
      if (entry.pending != '0) assert (entry.state == TRK_SNOOP || entry.vstate == VIC_SNOOP);

      // a victim snoop round ends in the cycle after its last answer is in
      if ($past(rst_n) && $past(entry.vstate) == VIC_SNOOP && $past(!ctl.alloc))
        assert ((entry.vstate == VIC_SNOOP) == ($past(entry.pending) != '0));
    end
  end

  // a round of three cores that ends with two answers in one cycle
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (entry.state == TRK_SNOOP && $countones(
          expect_q
      ) == 3 && entry.pending == '0 && $countones(
          $past(entry.pending)
      ) == 2);
      cover (entry.vstate == VIC_EVICT && $past(
          entry.vstate
      ) == VIC_SNOOP && $countones(
          expect_q
      ) == 2);
    end
  end

endmodule
