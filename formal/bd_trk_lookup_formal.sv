module bd_trk_lookup_formal
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input trk_entry_t entries[NUM_TRK],
    input logic [NUM_RAC-1:0] rac_filling,
    input logic valid,
    input line_addr_t addr
);

  bd_lookup_if lookup ();

  assign lookup.valid = valid;
  assign lookup.addr  = addr;

  bd_trk_lookup u_lookup (
      .entries(entries),
      .rac_filling(rac_filling),
      .lookup(lookup.trk)
  );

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
      if (holds_line(entries[e].state) && same_set(entries[e].addr, addr))
        assert (lookup.trk_locked_ways[entries[e].way]);
      if (entries[e].release_main && same_set(entries[e].rel_addr, addr))
        assert (lookup.trk_locked_ways[entries[e].rel_way]);
      if (entries[e].vstate != VIC_NONE && same_set(entries[e].victim_addr, addr))
        assert (lookup.trk_locked_ways[entries[e].victim_way]);
    end
  end

  always_ff @(posedge clk) begin
    cover (valid && lookup.trk_mergeable && lookup.trk_owner == trk_idx_t'(37));
    cover (valid && $countones(holds) == 3 && holds[lookup.trk_owner] && lookup.trk_owner != 0);
  end

endmodule
