module bd_trk_lock_merge_formal
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input trk_entry_ctl_t owner_free,
    input trk_entry_ctl_t reader_free,
    input logic fill_valid,
    input logic fill_slot,
    input way_t fill_way
);

  // entry 0 owns the miss and entry 1 reads on it
  localparam trk_idx_t OWNER = trk_idx_t'(0);

  trk_entry_t owner;
  trk_entry_t reader;
  trk_entry_ctl_t owner_ctl;
  trk_entry_ctl_t reader_ctl;
  bank_evt_t fill;

  bd_trk_entry u_owner (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (owner_ctl),
      .entry(owner)
  );

  bd_trk_entry u_reader (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (reader_ctl),
      .entry(reader)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  // The RAC's fill of an owner's miss: its event names the owner as trk and rac, on
  // the line of the miss, and is selected for both entries as bd_tracker does. The
  // owner's next miss may be decided before the last one's fill, so two can be due.
  logic [1:0] fill_due_q;
  line_addr_t fill_addr_q[2];
  logic [1:0] due_for_reader;
  logic [1:0] due_for_record;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      due_for_reader[k] = fill_due_q[k] && fill_addr_q[k] == reader.addr;
      due_for_record[k] = fill_due_q[k] && fill_addr_q[k] == reader.rel_addr;
    end
  end

  always_comb begin
    fill = '0;
    fill.kind = EVT_FILL_DONE;
    fill.trk = OWNER;
    fill.rac = rac_idx_t'(OWNER);
    fill.addr = fill_addr_q[fill_slot];
    fill.way = fill_way;

    owner_ctl = owner_free;
    reader_ctl = reader_free;
    if (fill_valid) begin
      owner_ctl.evt_hit = 1'b1;
      owner_ctl.evt = fill;
    end else if (owner_free.evt_hit && owner_free.evt.kind == EVT_FILL_DONE) begin
      owner_ctl.evt_hit = 1'b0;
    end
    owner_ctl.rel_fill_done = fill_valid && owner.rel_fill_rac == OWNER &&
        owner.rel_addr == fill.addr;
    owner_ctl.rel_fill_way = fill.way;
    owner_ctl.ack_fill_rac = OWNER;
    reader_ctl.fill_merged = fill_valid && reader.state == TRK_MERGED &&
        reader.merge_owner == OWNER && reader.addr == fill.addr;
    reader_ctl.fill_way = fill.way;
    reader_ctl.ack_fill_rac = reader.state == TRK_MERGED ? reader.merge_owner : trk_idx_t'(1);
    if (reader.rel_fill_rac == OWNER)
      reader_ctl.rel_fill_done = fill_valid && reader.rel_addr == fill.addr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_due_q <= '0;
    end else begin
      if (fill_valid) fill_due_q[fill_slot] <= 1'b0;
      if (owner_ctl.evt_hit && owner_ctl.evt.kind == EVT_MISS &&
          owner.state inside {TRK_QUEUED, TRK_SNP_DONE}) begin
        fill_due_q[fill_due_q[0]]  <= 1'b1;
        fill_addr_q[fill_due_q[0]] <= owner.addr;
      end
    end
  end

  // Contracts of the parts around the two entries. Ingress allocates only an idle
  // entry or one whose GrantAck is taken in the same cycle, and holds a request whose
  // entry's record still holds its line, or will from the next cycle. A GrantAck
  // is taken only with the record and the victim lock handed on, and the RAC fills
  // only a miss it was sent, once, after the victim is out, and keeps at most the last
  // miss and the one before. A release engine hands
  // on only a held record that does not wait for its fill. The bank merges a reader
  // only onto a missing owner whose line it looked up, and since the bank's P1 hold
  // keeps the fill out of P2 until the merge's event is taken, the owner still holds
  // that line, by its miss or its waiting record, when the event comes. The merge and
  // the fill of one line come from one bank, so never in the same cycle.
  always_comb begin
    if (!started_q) assume (!rst_n);
    if (owner_ctl.alloc) begin
      assume (owner.state == TRK_IDLE ||
              (owner_ctl.grant_ack &&
               owner.state inside {TRK_GRANTED, TRK_MISS, TRK_MERGED} &&
               owner_ctl.alloc_addr != owner.addr));
      assume (!(owner.release_main && owner.rel_addr == owner_ctl.alloc_addr));
    end
    if (reader_ctl.alloc) begin
      assume (reader.state == TRK_IDLE ||
              (reader_ctl.grant_ack &&
               reader.state inside {TRK_GRANTED, TRK_MISS, TRK_MERGED} &&
               reader_ctl.alloc_addr != reader.addr));
      assume (!(reader.release_main && reader.rel_addr == reader_ctl.alloc_addr));
    end
    if (owner_ctl.grant_ack)
      assume (!owner.release_main && !owner.release_victim && owner.vstate == VIC_NONE);
    if (reader_ctl.grant_ack)
      assume (!reader.release_main && !reader.release_victim && reader.vstate == VIC_NONE);
    if (fill_valid) begin
      assume (fill_due_q[fill_slot]);
      assume (!(reader_ctl.evt_hit && reader_ctl.evt.kind == EVT_MERGE));
      if (owner.state == TRK_MISS && owner.addr == fill.addr) assume (owner.vstate == VIC_NONE);
    end
    if (owner_free.evt_hit && owner_free.evt.kind == EVT_MISS) assume (fill_due_q != '1);
    if (reader_ctl.evt_hit && reader_ctl.evt.kind == EVT_FILL_DONE)
      assume (reader.state == TRK_MISS && reader.vstate == VIC_NONE);
    if (owner_ctl.release_main_done) assume (owner.release_main && !owner.rel_fill_wait);
    if (reader_ctl.release_main_done) assume (reader.release_main && !reader.rel_fill_wait);
    if (owner_ctl.release_victim_done) assume (owner.release_victim);
    if (reader_ctl.release_victim_done) assume (reader.release_victim);
    if (owner_ctl.evt_hit && owner_ctl.evt.kind == EVT_WAIT) assume (owner.state != TRK_SNP_DONE);
    if (reader_ctl.evt_hit && reader_ctl.evt.kind == EVT_WAIT)
      assume (reader.state != TRK_SNP_DONE);
    if (reader_ctl.evt_hit && reader_ctl.evt.kind == EVT_MERGE && reader.state == TRK_QUEUED &&
        !reader_ctl.merge_closed) begin
      assume (reader_ctl.evt.owner == OWNER);
      assume (due_for_reader != '0);
      assume ((owner.state == TRK_MISS && owner.addr == reader.addr) ||
              (owner.release_main && owner.rel_fill_wait && owner.rel_addr == reader.addr));
    end
  end

  // the owner's request holds the reader's line from the merge to the fill
  logic owner_holds;

  assign owner_holds = (holds_line(
      owner.state
  ) && owner.addr == reader.addr) || (owner.release_main && owner.rel_addr == reader.addr);

  always_comb begin
    if (started_q && rst_n) begin
      if (reader.state == TRK_MERGED) begin
        assert ((owner.state == TRK_MISS && owner.addr == reader.addr) ||
                (owner.release_main && owner.rel_fill_wait && owner.rel_addr == reader.addr));
        assert (due_for_reader != '0);
      end
      if (reader_ctl.fill_merged) assert (owner_holds);
      if (reader.release_main && reader.rel_fill_wait && reader.rel_fill_rac == OWNER) begin
        assert ((holds_line(
            owner.state
        ) && owner.addr == reader.rel_addr) ||
            (owner.release_main && owner.rel_addr == reader.rel_addr));
        assert (due_for_record != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (reader_ctl.fill_merged && !holds_line(owner.state));
      cover (reader.release_main && reader.rel_fill_wait && reader.rel_fill_rac == OWNER &&
             owner.state == TRK_MISS);
    end
  end

endmodule
