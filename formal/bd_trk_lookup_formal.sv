module bd_trk_lookup_formal
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input trk_entry_t entries[NUM_TRK],
    input logic [NUM_RAC-1:0] rac_filling,
    input logic issue,
    input line_addr_t p0_addr,
    input logic hold
);

  bd_lookup_if lookup ();

  bd_trk_lookup u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .entries(entries),
      .rac_filling(rac_filling),
      .lookup(lookup.trk)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_n);

  // the bank's P1 register, which the lookup keeps a copy of: a pass issued at P0
  // loads it, and one that is not held moves on to P2
  logic p1_valid;
  line_addr_t p1_addr;
  logic advance;

  assign advance = p1_valid && !hold;
  assign lookup.p1_load = issue;
  assign lookup.p1_next_addr = p0_addr;
  assign lookup.p1_next_valid = issue || (p1_valid && !advance);

  always_ff @(posedge clk) begin
    if (!rst_n) p1_valid <= 1'b0;
    else if (issue) p1_valid <= 1'b1;
    else if (advance) p1_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (issue) p1_addr <= p0_addr;
  end

  // The answers are checked for the copy's line and any contents of the entries,
  // and the copy against P1, which together give the answers for the pass in P1.
  // Checked against P1 directly, the proof did not finish within 14 minutes.
  logic valid;
  line_addr_t addr;

  assign valid = u_lookup.valid_q;
  assign addr  = u_lookup.addr_q;

  // reference: every hold on the line, by request, release record or victim
  logic [NUM_TRK-1:0] holds;
  logic [NUM_TRK-1:0] reserved;
  logic [NUM_TRK-1:0] missing;
  trk_entry_t owner;

  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      holds[e] = (holds_line(entries[e].state) && entries[e].addr == addr) ||
          (entries[e].release_main && entries[e].rel_addr == addr) ||
          (entries[e].vstate != VIC_NONE && entries[e].victim_addr == addr) ||
          (entries[e].release_victim && entries[e].victim_addr == addr);
      reserved[e] = entries[e].reserved && entries[e].addr == addr;
      missing[e] = entries[e].state == TRK_MISS && entries[e].addr == addr && !rac_filling[e];
    end
    owner = entries[lookup.trk_owner];
  end

  // the lock rule: an entry waiting for the home holds its line alone
  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      if (missing[e]) assume ((holds & ~(NUM_TRK'(1) << e)) == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // the copy follows P1
      assert (valid == p1_valid);
      if (p1_valid) assert (addr == p1_addr);

      // a hold is never missed, and the owner named is a holder, else a reservation
      assert (lookup.trk_hit == (valid && (holds != '0 || reserved != '0)));
      if (valid && holds != '0) assert (holds[lookup.trk_owner]);
      if (valid && holds == '0 && reserved != '0) assert (reserved[lookup.trk_owner]);

      // the remote phase and the merge are those of the owner
      assert (lookup.trk_remote == (valid && missing != '0));
      if (lookup.trk_remote) begin
        assert (missing[lookup.trk_owner]);
        assert (lookup.trk_mergeable == (owner.op == REQ_RDS && owner.msg_type == MSG_GETS));
      end
      if (lookup.trk_mergeable) assert (lookup.trk_remote);

      // every way that a hold keeps in the looked-up set is out of victim choice
      for (int e = 0; e < NUM_TRK; e++) begin
        if (valid && holds_line(entries[e].state) && same_set(entries[e].addr, addr))
          assert (lookup.trk_locked_ways[entries[e].way]);
        if (valid && entries[e].release_main && !entries[e].rel_fill_wait && same_set(
                entries[e].rel_addr, addr
            ))
          assert (lookup.trk_locked_ways[entries[e].rel_way]);
        if (valid && entries[e].vstate != VIC_NONE && same_set(entries[e].victim_addr, addr))
          assert (lookup.trk_locked_ways[entries[e].victim_way]);
      end
    end
  end

  // a lookup of a pass held in P1, answered from the copy kept while P0 moved on
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (valid && lookup.trk_mergeable && lookup.trk_owner == trk_idx_t'(37));
      cover (valid && $countones(holds) == 3 && holds[lookup.trk_owner] && lookup.trk_owner != 0);
      cover (valid && $past(p1_valid && hold) && lookup.trk_hit && $past(p0_addr) != addr);
    end
  end

endmodule
