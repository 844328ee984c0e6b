module bd_trk_lock_release_formal
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input trk_entry_t entry_fields[NUM_TRK],
    input logic [NUM_TRK-1:0][1:0] addr_line,
    input logic [NUM_TRK-1:0][1:0] rel_line,
    input logic [NUM_TRK-1:0][1:0] victim_line,
    input logic [NUM_FWD-1:0] fwd_waiting,
    input logic [NUM_FWD-1:0][1:0] fwd_line,
    input logic [NUM_FWD-1:0] fwd_all,
    input logic [NUM_SLOTS-1:0] older[NUM_SLOTS],
    input logic [NUM_RAC-1:0] rac_filling,
    input logic evt_valid,
    input bank_evt_t evt_fields,
    input logic [1:0] evt_line
);

  localparam bank_t BANK = 2'd1;

  // The engine compares line addresses only for equality and by bank, so two lines of
  // its bank and two of another stand for all of them.
  localparam line_addr_t LINE[4] = '{
      make_addr(BANK, '0, tag_t'(0)),
      make_addr(BANK, '0, tag_t'(1)),
      make_addr(BANK + 1'b1, '0, tag_t'(0)),
      make_addr(BANK + 1'b1, '0, tag_t'(1))
  };

  trk_entry_t entries [NUM_TRK];
  line_addr_t fwd_addr[NUM_FWD];
  bank_evt_t  evt;

  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      entries[e] = entry_fields[e];
      entries[e].addr = LINE[addr_line[e]];
      entries[e].bank = addr_bank(LINE[addr_line[e]]);
      entries[e].rel_addr = LINE[rel_line[e]];
      entries[e].victim_addr = LINE[victim_line[e]];
    end
    for (int f = 0; f < NUM_FWD; f++) fwd_addr[f] = LINE[fwd_line[f]];
    evt = evt_fields;
    evt.addr = LINE[evt_line];
  end

  // match vectors formed as the tracker forms them for this engine's bank
  line_above_t line;
  logic [NUM_TRK-1:0] main_match;
  logic [NUM_TRK-1:0] record_match;
  logic [NUM_TRK-1:0] victim_match;

  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      main_match[e] = entries[e].addr[LINE_ADDR_W-1:BANK_W] == line && entries[e].bank == BANK;
      record_match[e] = entries[e].rel_addr[LINE_ADDR_W-1:BANK_W] == line &&
          addr_bank(entries[e].rel_addr) == BANK;
      victim_match[e] = entries[e].victim_addr[LINE_ADDR_W-1:BANK_W] == line &&
          addr_bank(entries[e].victim_addr) == BANK;
    end
  end

  logic [NUM_TRK-1:0] main_done;
  logic [NUM_TRK-1:0] victim_done;
  logic [NUM_TRK-1:0] handoff;
  logic [NUM_FWD-1:0] fwd_handoff;
  logic arrival_take;

  bd_trk_release #(
      .BANK(int'(BANK))
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .entries(entries),
      .fwd_waiting(fwd_waiting),
      .fwd_addr(fwd_addr),
      .fwd_all(fwd_all),
      .older(older),
      .rac_filling(rac_filling),
      .main_match(main_match),
      .record_match(record_match),
      .victim_match(victim_match),
      .evt_valid(evt_valid),
      .evt(evt),
      .line(line),
      .main_done(main_done),
      .victim_done(victim_done),
      .handoff(handoff),
      .fwd_handoff(fwd_handoff),
      .arrival_take(arrival_take)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  // the lock fields of every entry one cycle back
  logic [NUM_TRK-1:0] record_q;
  logic [NUM_TRK-1:0] fill_wait_q;
  line_addr_t record_addr_q[NUM_TRK];
  logic [NUM_TRK-1:0] victim_q;
  line_addr_t victim_addr_q[NUM_TRK];
  bank_t victim_bank_q[NUM_TRK];
  logic [NUM_TRK-1:0] main_done_q;
  logic [NUM_TRK-1:0] victim_done_q;

  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_TRK; e++) begin
      record_q[e] <= rst_n && entries[e].release_main;
      fill_wait_q[e] <= entries[e].rel_fill_wait;
      record_addr_q[e] <= entries[e].rel_addr;
      victim_q[e] <= rst_n && entries[e].release_victim;
      victim_addr_q[e] <= entries[e].victim_addr;
      victim_bank_q[e] <= entries[e].bank;
    end
    main_done_q   <= main_done;
    victim_done_q <= victim_done;
  end

  // What the entries keep (bd_trk_lock_entry proof): a record waits for its fill only
  // from its start, keeps its line while it lives and is cleared only when handed on,
  // which for a line of this bank only this engine does. A victim is either locked or
  // in its record, and the record keeps its line and the entry's bank while it lives.
  // A victim lies in its entry's bank (tracker checker). Reset clears every record.
  always_comb begin
    if (!started_q) assume (!rst_n);
    for (int e = 0; e < NUM_TRK; e++) begin
      if (entries[e].rel_fill_wait) assume (entries[e].release_main);
      if (entries[e].vstate != VIC_NONE) assume (!entries[e].release_victim);
      if (holds_victim(entries[e].vstate, entries[e].release_victim))
        assume (addr_bank(entries[e].victim_addr) == entries[e].bank);
      if (record_q[e] && entries[e].release_main) begin
        assume (!(entries[e].rel_fill_wait && !fill_wait_q[e]));
        assume (entries[e].rel_addr == record_addr_q[e]);
      end
      if (record_q[e] && addr_bank(record_addr_q[e]) == BANK) begin
        assume (entries[e].release_main == !main_done_q[e]);
      end
      if (victim_q[e] && entries[e].release_victim) begin
        assume (entries[e].victim_addr == victim_addr_q[e]);
        assume (entries[e].bank == victim_bank_q[e]);
      end
      if (victim_q[e] && victim_bank_q[e] == BANK) begin
        assume (entries[e].release_victim == !victim_done_q[e]);
      end
      if (started_q && !rst_n) assume (!entries[e].release_main && !entries[e].release_victim);
    end
  end

  // what is left on a woken waiter's line once this cycle's hand-on is done
  logic [NUM_TRK-1:0] left;
  logic [NUM_TRK-1:0] reserved;
  line_addr_t woken_addr;

  always_comb begin
    woken_addr = '0;
    for (int e = 0; e < NUM_TRK; e++) if (handoff[e]) woken_addr = entries[e].addr;
    for (int f = 0; f < NUM_TRK; f++) begin
      left[f] = (holds_line(entries[f].state) && entries[f].addr == woken_addr) ||
          (entries[f].release_main && entries[f].rel_addr == woken_addr && !main_done[f]) ||
          (entries[f].vstate != VIC_NONE && entries[f].victim_addr == woken_addr) ||
          (entries[f].release_victim && entries[f].victim_addr == woken_addr && !victim_done[f]);
      reserved[f] = entries[f].reserved && entries[f].addr == woken_addr;
    end
  end

  // waits on a line that a hand-on left free up to two cycles back, until stage B names
  // the line again or a wait on it is taken
  logic hand_on;
  logic event_line;
  logic late;
  logic late_two;

  bd_trk_late_wait u_late (
      .clk(clk),
      .rst_n(rst_n),
      .entries(entries),
      .evt(evt),
      .fwd_waiting(fwd_waiting),
      .fwd_addr(fwd_addr),
      .evt_valid(evt_valid),
      .main_done(main_done),
      .victim_done(victim_done),
      .arrival_take(arrival_take),
      .hand_on(hand_on),
      .event_line(event_line),
      .late(late),
      .late_two(late_two)
  );

  // a pick that an event held in stage S two cycles back
  logic held_q;
  logic held_two_q;

  always_ff @(posedge clk) begin
    held_q <= rst_n && u_release.pick_q != '0 && event_line;
    held_two_q <= rst_n && held_q;
  end

  always_comb begin
    if (started_q && rst_n) begin
      // a hand-on names one live lock of this bank, never a record waiting for its fill
      assert ($countones(main_done | victim_done) <= 1);
      for (int e = 0; e < NUM_TRK; e++) begin
        if (main_done[e]) begin
          assert (record_q[e] && !fill_wait_q[e] && addr_bank(record_addr_q[e]) == BANK);
          assert (entries[e].release_main && !entries[e].rel_fill_wait && addr_bank(
              entries[e].rel_addr
          ) == BANK);
        end
        if (victim_done[e]) begin
          assert (victim_q[e] && victim_bank_q[e] == BANK);
          assert (entries[e].release_victim && entries[e].bank == BANK);
        end
      end

      // the hand-on names the lock's own line
      for (int e = 0; e < NUM_TRK; e++) begin
        if (main_done[e]) assert (line == entries[e].rel_addr[LINE_ADDR_W-1:BANK_W]);
        if (victim_done[e]) assert (line == entries[e].victim_addr[LINE_ADDR_W-1:BANK_W]);
      end

      // stage S holds at most one live lock of this bank, which stage B does not hold
      assert ($countones(u_release.pick_q) <= 1);
      for (int e = 0; e < NUM_TRK; e++) begin
        if (u_release.pick_q[e]) begin
          assert (entries[e].release_main && !entries[e].rel_fill_wait && addr_bank(
              entries[e].rel_addr
          ) == BANK);
          assert (!(u_release.b_main_q && u_release.b_index_q == trk_idx_t'(e)));
        end
        if (u_release.pick_q[NUM_TRK+e]) begin
          assert (entries[e].release_victim && entries[e].bank == BANK);
          assert (!(u_release.b_victim_q && u_release.b_index_q == trk_idx_t'(e)));
        end
      end

      // stage B holds the whole line of the lock it names
      if (u_release.b_main_q || u_release.b_victim_q) begin
        assert (u_release.b_valid_q && !u_release.b_remote_q);
        assert (!(u_release.b_main_q && u_release.b_victim_q));
      end
      if (u_release.b_main_q) assert (u_release.b_addr_q == entries[u_release.b_index_q].rel_addr);
      if (u_release.b_victim_q)
        assert (u_release.b_addr_q == entries[u_release.b_index_q].victim_addr);

      // a wait decided from a lookup that saw the lock up to its hand-on is taken
      if (late) assert (arrival_take);

      // a waiter is woken on its own line once no lock or reservation is left there
      if (handoff != '0) begin
        for (int e = 0; e < NUM_TRK; e++)
        if (handoff[e]) assert (entries[e].state == TRK_WAIT_LINE);
        assert (left == '0);
        assert (reserved == '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (handoff != '0 && main_done != '0);
      cover (handoff != '0 && victim_done != '0);
      cover (hand_on && held_two_q);
      cover (late_two && arrival_take);
    end
  end

endmodule
