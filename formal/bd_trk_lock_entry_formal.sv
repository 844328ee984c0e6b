module bd_trk_lock_entry_formal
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

  // Ingress allocates only an idle entry, or one whose GrantAck is taken in the same
  // cycle, and then for another line. The response check takes a GrantAck only
  // with the release record and victim lock handed on (bd_trk_srsp proof). The RAC
  // fills a missing entry only once its victim is out, and the bank never tells a
  // completion pass to wait. A release engine hands on only a record or victim lock
  // that is there, and never a record waiting for its fill (bd_trk_lock_release proof).
  always_comb begin
    if (!started_q) assume (!rst_n);
    if (ctl.alloc)
      assume (entry.state == TRK_IDLE ||
              (ctl.grant_ack && entry.state inside {TRK_GRANTED, TRK_MISS, TRK_MERGED} &&
               ctl.alloc_addr != entry.addr));
    if (ctl.grant_ack) assume (!entry.release_main && !entry.release_victim);
    if (ctl.grant_ack && entry.state != TRK_GRANTED) assume (entry.vstate == VIC_NONE);
    if (ctl.evt_hit && ctl.evt.kind == EVT_FILL_DONE && entry.state == TRK_MISS)
      assume (entry.vstate == VIC_NONE);
    if (ctl.fill_merged && entry.state == TRK_MERGED) assume (entry.vstate == VIC_NONE);
    if (ctl.evt_hit && ctl.evt.kind == EVT_WAIT) assume (entry.state != TRK_SNP_DONE);
    if (ctl.release_main_done) assume (entry.release_main && !entry.rel_fill_wait);
    if (ctl.release_victim_done) assume (entry.release_victim);
  end

  // the entry and its inputs one cycle back
  logic checked_q;
  trk_entry_t last_q;
  trk_entry_ctl_t ctl_q;

  always_ff @(posedge clk) begin
    checked_q <= started_q && rst_n;
    last_q <= entry;
    ctl_q <= ctl;
  end

  logic last_decode;
  logic decided;
  logic main_now;
  logic main_last;
  logic main_begins;
  logic record_begins;
  logic victim_begins;
  logic victim_record_begins;
  logic ack_taken;

  assign last_decode = last_q.state inside {TRK_QUEUED, TRK_SNP_DONE};
  assign decided = ctl_q.evt_hit && ctl_q.evt.kind inside {EVT_GRANT, EVT_SNOOP, EVT_MISS};
  assign main_now = holds_line(entry.state);
  assign main_last = holds_line(last_q.state);
  assign main_begins = main_now && !main_last;
  assign record_begins = entry.release_main &&
      !(last_q.release_main && last_q.rel_addr == entry.rel_addr);
  assign victim_begins = entry.vstate != VIC_NONE &&
      !(last_q.vstate != VIC_NONE && last_q.victim_addr == entry.victim_addr);
  assign victim_record_begins = entry.release_victim &&
      !(last_q.release_victim && last_q.victim_addr == entry.victim_addr);
  assign ack_taken = ctl_q.grant_ack && last_q.state inside {TRK_GRANTED, TRK_MISS, TRK_MERGED};

  always_comb begin
    if (checked_q && rst_n) begin
      // a request's lock begins only at the bank's decision or at the fill it merged on
      if (main_now) assert (entry.addr == last_q.addr);
      if (main_begins)
        assert ((last_decode && decided) || (last_q.state == TRK_MERGED && ctl_q.fill_merged));

      // a release record takes over the request's own line in the cycle its lock ends
      if (record_begins) begin
        assert (!last_q.release_main);
        assert (entry.rel_addr == last_q.addr);
        assert (main_last || last_q.state == TRK_MERGED);
        assert (!main_now);
      end
      if (ack_taken) assert (entry.release_main && entry.rel_addr == last_q.addr);
      if (ack_taken && last_q.state == TRK_MERGED && !ctl_q.fill_merged)
        assert (entry.rel_fill_wait);
      if (ack_taken && last_q.state == TRK_MISS && !(ctl_q.evt_hit &&
          ctl_q.evt.kind == EVT_FILL_DONE && ctl_q.evt.addr == last_q.addr))
        assert (entry.rel_fill_wait);
      if (entry.rel_fill_wait) assert (entry.release_main);
      if (entry.release_main && !record_begins) begin
        if (entry.rel_fill_wait) assert (last_q.rel_fill_wait);
        if (!entry.rel_fill_wait && last_q.rel_fill_wait) assert (ctl_q.rel_fill_done);
        assert (entry.rel_fill_rac == last_q.rel_fill_rac);
      end

      // a victim is locked only by the miss that chose it, and its record follows the eviction
      if (victim_begins)
        assert (last_decode && ctl_q.evt_hit && ctl_q.evt.kind == EVT_MISS &&
                ctl_q.evt.victim_valid && entry.victim_addr == ctl_q.evt.victim_addr);
      if (victim_record_begins)
        assert (last_q.vstate == VIC_WAIT && entry.vstate == VIC_NONE &&
                entry.victim_addr == last_q.victim_addr);
      if (victim_record_begins) assert (!last_q.release_victim);
      if (entry.vstate != VIC_NONE) assert (entry.state == TRK_MISS && !entry.release_victim);
      if (entry.release_victim) assert (entry.state inside {TRK_MISS, TRK_GRANTED});

      // a record ends only when the release engine hands it on
      if (last_q.release_main && !entry.release_main) assert (ctl_q.release_main_done);
      if (last_q.release_victim && !entry.release_victim) assert (ctl_q.release_victim_done);
    end
  end

  always_ff @(posedge clk) begin
    if (checked_q && rst_n) begin
      cover (record_begins && last_q.state == TRK_MERGED);
      cover (victim_record_begins && entry.state == TRK_MISS);
      cover (main_begins && last_q.state == TRK_MERGED);
      cover (record_begins && entry.state == TRK_QUEUED && entry.rel_fill_wait);
    end
  end

endmodule
