module bd_trk_lookup
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // each entry is passed whole and only its lock fields are read here
    input trk_entry_t entries[NUM_TRK],
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_RAC-1:0] rac_filling,
    bd_lookup_if.trk lookup
);

  // copy of the bank's P1 address and valid
  logic valid_q;
  line_addr_t addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      addr_q  <= '0;
    end else begin
      valid_q <= lookup.p1_next_valid;
      if (lookup.p1_load) addr_q <= lookup.p1_next_addr;
    end
  end

  logic [ NUM_TRK-1:0] main_match;
  logic [ NUM_TRK-1:0] main_held;
  logic [ NUM_TRK-1:0] held_locked;
  logic [ NUM_TRK-1:0] held_reserved;
  logic [ NUM_TRK-1:0] remote;
  logic [ NUM_TRK-1:0] mergeable;
  logic [NUM_WAYS-1:0] locked_ways;

  // address match against every lock, and what each entry would answer as the owner
  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      main_match[e] = entries[e].addr == addr_q;
      main_held[e] = holds_line(entries[e].state) && main_match[e];
      held_locked[e] = main_held[e] ||
          (entries[e].release_main && entries[e].rel_addr == addr_q) || (holds_victim(
          entries[e].vstate, entries[e].release_victim) && entries[e].victim_addr == addr_q);
      held_reserved[e] = entries[e].reserved && main_match[e];
      remote[e] = main_held[e] && (entries[e].state == TRK_MISS) && !rac_filling[e];
      mergeable[e] = (entries[e].op == REQ_RDS) && (entries[e].msg_type == MSG_GETS);
    end
  end

  // ways of the looked-up set that a lock holds, kept out of victim choice
  always_comb begin
    locked_ways = '0;
    for (int e = 0; e < NUM_TRK; e++) begin
      if (holds_line(entries[e].state) && same_set(entries[e].addr, addr_q))
        locked_ways[entries[e].way] = 1'b1;
      // a record still waiting for its fill has a busy way, and a reader's record no way yet
      if (entries[e].release_main && !entries[e].rel_fill_wait && same_set(
              entries[e].rel_addr, addr_q
          ))
        locked_ways[entries[e].rel_way] = 1'b1;
      if (holds_victim(
              entries[e].vstate, entries[e].release_victim
          ) && same_set(
              entries[e].victim_addr, addr_q
          ))
        locked_ways[entries[e].victim_way] = 1'b1;
    end
  end

  assign lookup.trk_locked_ways = locked_ways;

  // A line held by more than one entry is held only by the readers of one fill and
  // their release records, none of them missing, so the owner's answers are an
  // AND-OR over the matches.
  // A real lock outranks a reservation for a woken waiter.
  assign lookup.trk_hit = valid_q && ((held_locked != '0) || (held_reserved != '0));
  assign lookup.trk_owner = (held_locked != '0) ? first_index(
      held_locked
  ) : first_index(
      held_reserved
  );
  assign lookup.trk_remote = valid_q && ((held_locked & remote) != '0);
  assign lookup.trk_mergeable = valid_q && ((held_locked & remote & mergeable) != '0);

endmodule
