module bd_trk_entry
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input trk_entry_ctl_t ctl,
    output trk_entry_t entry
);

  trk_entry_t q;
  trk_entry_t d;
  trk_entry_t next;
  // verilator lint_off UNUSEDSIGNAL
  // the whole event is selected for the entry and only some of its fields apply
  bank_evt_t evt;
  // verilator lint_on UNUSEDSIGNAL
  logic from_decode;
  logic own_fill;
  logic fill_now;

  assign evt = ctl.evt;
  assign from_decode = (q.state == TRK_QUEUED) || (q.state == TRK_SNP_DONE);
  assign own_fill = ctl.evt_hit && (evt.kind == EVT_FILL_DONE) && (q.state == TRK_MISS) &&
      (evt.addr == q.addr);
  assign fill_now = own_fill || (ctl.fill_merged && q.state == TRK_MERGED);

  always_comb begin
    d = q;

    // timer and snoop bookkeeping
    if (q.timer != '0) d.timer = q.timer - 1'b1;
    d.unsent  = q.unsent & ~ctl.snp_load;
    d.pending = q.pending & ~ctl.snp_count;
    if (ctl.data_write) begin
      d.has_data = 1'b1;
      d.dirty = 1'b1;
      d.poison = ctl.data_poison;
    end

    // timers that end a wait
    if (q.state == TRK_WAIT_RETRY && q.timer == '0) d.state = TRK_REPLAY;
    if (q.vstate == VIC_RETRY && q.timer == '0) d.vstate = VIC_EVICT;
    if (q.vstate == VIC_SNOOP && q.pending == '0) d.vstate = VIC_EVICT;

    // bank decisions
    if (ctl.evt_hit) begin
      case (evt.kind)
        EVT_GRANT: begin
          if (from_decode) begin
            d.state = TRK_GRANTED;
            d.way = evt.way;
            d.reserved = 1'b0;
          end
        end
        EVT_WAIT: begin
          if (from_decode) begin
            d.aged = 1'b1;
            // a completion pass is never told to wait, but if it is, its lock must go
            if (q.state == TRK_SNP_DONE) begin
              d.release_main = 1'b1;
              d.rel_addr = q.addr;
              d.rel_way = q.way;
              d.rel_fill_wait = 1'b0;
            end
            if (is_wbb_wait(evt.trk, evt.owner, evt.owner_is_fwd)) begin
              d.state = ctl.wbb_take ? TRK_REPLAY : TRK_WAIT_WBB;
            end else begin
              d.state = ctl.wait_take ? TRK_REPLAY : TRK_WAIT_LINE;
              d.reserved = ctl.wait_take;
            end
          end
        end
        EVT_MERGE: begin
          // the owner's answer is already fixed, so the reader tries again later
          if (q.state == TRK_QUEUED && ctl.merge_closed) begin
            d.state = TRK_WAIT_RETRY;
            d.timer = RETRY_DELAY;
          end else if (q.state == TRK_QUEUED) begin
            d.state = TRK_MERGED;
            d.merge_owner = evt.owner;
            d.reserved = 1'b0;
          end
        end
        EVT_SNOOP: begin
          if (from_decode) begin
            d.state = TRK_SNOOP;
            d.way = evt.way;
            d.reserved = 1'b0;
            d.pending = evt.cores;
            d.unsent = evt.cores;
            d.snooped = evt.cores;
            d.snp_op = evt.snp_op;
            d.snp_victim = 1'b0;
            d.has_data = 1'b0;
            d.dirty = 1'b0;
            d.poison = 1'b0;
            d.timer = '0;
          end
        end
        EVT_MISS: begin
          if (from_decode) begin
            d.state = TRK_MISS;
            d.way = evt.way;
            d.reserved = 1'b0;
            d.msg_type = evt.msg_type;
            d.has_data = 1'b0;
            d.dirty = 1'b0;
            d.poison = 1'b0;
            if (evt.victim_valid) begin
              d.victim_addr = evt.victim_addr;
              d.victim_way  = evt.way;
              if (evt.victim_sharers != '0) begin
                d.vstate = VIC_SNOOP;
                d.pending = evt.victim_sharers;
                d.unsent = evt.victim_sharers;
                d.snooped = evt.victim_sharers;
                d.snp_op = SNP_INV;
                d.snp_victim = 1'b1;
              end else begin
                d.vstate  = VIC_EVICT;
                d.snooped = '0;
              end
            end
          end
        end
        EVT_EVICT_DONE: begin
          if (q.vstate == VIC_WAIT) begin
            d.vstate = VIC_NONE;
            d.release_victim = 1'b1;
          end
        end
        EVT_FILL_DONE: begin
          // a fill of the entry's previous request is the release record's
          if (own_fill) begin
            d.state = TRK_GRANTED;
            d.way   = evt.way;
          end
        end
        EVT_RETRY: begin
          // the pass that was refused follows from the entry's own state
          if (q.vstate == VIC_WAIT) begin
            d.vstate = VIC_RETRY;
            d.timer  = RETRY_DELAY;
          end else if (q.state == TRK_SNP_DONE) begin
            d.state = TRK_SNOOP;
            d.timer = RETRY_DELAY;
          end else if (q.state == TRK_QUEUED) begin
            d.state = TRK_WAIT_RETRY;
            d.timer = RETRY_DELAY;
          end
        end
        default: ;  // coverage: event default
      endcase
    end

    // readers merged on a fill
    if (ctl.fill_merged && q.state == TRK_MERGED) begin
      d.state = TRK_GRANTED;
      d.way   = ctl.fill_way;
    end

    // The entry is free at its GrantAck and its release record keeps the lock. A
    // missing or merged entry that the RAC has answered leaves its record waiting
    // for the fill, whose event also brings the way.
    if (ctl.grant_ack && (q.state inside {TRK_GRANTED, TRK_MISS, TRK_MERGED})) begin
      d.state = TRK_IDLE;
      d.release_main = 1'b1;
      d.rel_addr = q.addr;
      d.rel_way = fill_now ? evt.way : q.way;
      d.rel_fill_wait = (q.state != TRK_GRANTED) && !fill_now;
      d.rel_fill_rac = ctl.ack_fill_rac;
      d.aged = 1'b0;
      d.reserved = 1'b0;
    end

    // woken from the line's wait list
    if (ctl.handoff && q.state == TRK_WAIT_LINE) begin
      d.state = TRK_REPLAY;
      d.reserved = 1'b1;
    end
    if (ctl.wbb_wake && q.state == TRK_WAIT_WBB) d.state = TRK_REPLAY;

    // fill of a released request
    if (ctl.rel_fill_done && q.rel_fill_wait) begin
      d.rel_fill_wait = 1'b0;
      d.rel_way = ctl.rel_fill_way;
    end

    // locks handed on
    if (ctl.release_main_done) d.release_main = 1'b0;
    if (ctl.release_victim_done) d.release_victim = 1'b0;

    // passes to the bank
    if (ctl.replay_load && q.state == TRK_REPLAY) d.state = TRK_QUEUED;
    // a replay given back has no pass in the bank, so nothing else moves it this cycle
    if (ctl.replay_back && q.state == TRK_QUEUED && d.state == TRK_QUEUED) d.state = TRK_REPLAY;
    if (ctl.done_load) begin
      if (q.vstate == VIC_EVICT) d.vstate = VIC_OFFER;
      else if (q.state == TRK_SNOOP) d.state = TRK_SNP_OFFER;
    end
    if (ctl.done_sent) begin
      if (q.vstate == VIC_OFFER) d.vstate = VIC_WAIT;
      else if (q.state == TRK_SNP_OFFER) d.state = TRK_SNP_DONE;
    end
    if (ctl.done_back && q.state == TRK_SNP_OFFER) d.state = TRK_SNOOP;
  end

  // New request. The release record and the victim lock stay, and so does the
  // record that a GrantAck taken in the same cycle has just loaded.
  always_comb begin
    next = d;
    if (ctl.alloc) begin
      next = '0;
      next.release_main = d.release_main;
      next.rel_addr = d.rel_addr;
      next.rel_way = d.rel_way;
      next.rel_fill_wait = d.rel_fill_wait;
      next.rel_fill_rac = d.rel_fill_rac;
      next.release_victim = d.release_victim;
      next.victim_addr = d.victim_addr;
      next.victim_way = d.victim_way;
      next.state = TRK_QUEUED;
      next.op = ctl.alloc_op;
      next.addr = ctl.alloc_addr;
      next.bank = addr_bank(ctl.alloc_addr);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) q <= '0;
    else q <= next;
  end

  assign entry = q;

endmodule
