module bd_trk_release_chk
  import bd_pkg::*;
  import bd_trk_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // each entry is passed whole and only its lock and wait fields are read here
    input trk_entry_t entries[NUM_TRK],
    input bank_evt_t evt,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_FWD-1:0] fwd_waiting,
    input line_addr_t fwd_addr[NUM_FWD],
    input logic evt_valid,
    input line_above_t line,
    input logic [NUM_TRK-1:0] main_done,
    input logic [NUM_TRK-1:0] victim_done,
    input logic arrival_take,
    input logic [2*NUM_TRK-1:0] pick,
    input logic b_valid,
    input logic b_remote,
    input line_addr_t b_addr,
    input logic b_main,
    input logic b_victim,
    input trk_idx_t b_index
);

  localparam bank_t THIS_BANK = bank_t'(BANK);

  // locks that this engine may hand on, now and one cycle back
  logic [NUM_TRK-1:0] record_live;
  logic [NUM_TRK-1:0] victim_live;
  logic [NUM_TRK-1:0] record_live_q;
  logic [NUM_TRK-1:0] victim_live_q;

  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      record_live[e] = entries[e].release_main && !entries[e].rel_fill_wait &&
          addr_bank(entries[e].rel_addr) == THIS_BANK;
      victim_live[e] = entries[e].release_victim && entries[e].bank == THIS_BANK;
    end
  end

  always_ff @(posedge clk) begin
    record_live_q <= rst_n ? record_live : '0;
    victim_live_q <= rst_n ? victim_live : '0;
  end

  // waits on a line that a hand-on left free up to two cycles back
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

  // stage B holds the whole line of the lock it names
  a_stage_b_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_main || b_victim |-> b_valid && !b_remote && !(b_main && b_victim))
  else $error("bank %0d stage B names a lock with an event or with two locks", BANK);
  a_stage_b_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_main || b_victim |->
      b_addr == (b_main ? entries[b_index].rel_addr : entries[b_index].victim_addr))
  else $error("bank %0d stage B line %h, entry %0d", BANK, $sampled(b_addr), $sampled(b_index));

  // stage S holds at most one lock
  a_pick_one :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(pick) <= 1)
  else $error("bank %0d stage S holds locks %h", BANK, $sampled(pick));

  for (genvar e = 0; e < NUM_TRK; e++) begin : g_entry
    // a hand-on names a lock of this bank that was live in the cycle before, and its line
    a_hand_on_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        main_done[e] |-> record_live_q[e] && record_live[e])
    else $error("bank %0d hands on the record of entry %0d, which was not live", BANK, e);
    a_victim_hand_on_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        victim_done[e] |-> victim_live_q[e] && victim_live[e])
    else $error("bank %0d hands on the victim of entry %0d, which was not live", BANK, e);
    a_hand_on_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        main_done[e] |-> line == entries[e].rel_addr[LINE_ADDR_W-1:BANK_W])
    else $error("bank %0d hands on line %h for the record of entry %0d", BANK, $sampled(line), e);
    a_victim_hand_on_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        victim_done[e] |-> line == entries[e].victim_addr[LINE_ADDR_W-1:BANK_W])
    else $error("bank %0d hands on line %h for the victim of entry %0d", BANK, $sampled(line), e);

    // a lock in stage S is still live and not in stage B
    a_pick_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick[e] |-> record_live[e] && !(b_main && b_index == trk_idx_t'(e)))
    else $error("bank %0d stage S holds the record of entry %0d, not live or in stage B", BANK, e);
    a_victim_pick_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick[NUM_TRK+e] |-> victim_live[e] && !(b_victim && b_index == trk_idx_t'(e)))
    else $error("bank %0d stage S holds the victim of entry %0d, not live or in stage B", BANK, e);
  end

  // a wait decided from a lookup that saw the lock up to its hand-on is taken
  a_late_wait_taken :
  assert property (@(posedge clk) disable iff (!rst_n) late |-> arrival_take)
  else $error("bank %0d leaves a wait on freed line %h untaken", BANK, $sampled(evt.addr));

  // late waits taken two cycles after the hand-on, and hand-ons of a pick held by an event
  logic   pick_held_q;
  logic   held_two_q;
  longint late_two_takes;
  longint held_hand_ons;

  always_ff @(posedge clk) begin
    pick_held_q <= rst_n && pick != '0 && event_line;
    held_two_q  <= rst_n && pick_held_q;
    if (!rst_n) begin
      late_two_takes <= 0;
      held_hand_ons  <= 0;
    end else begin
      if (late_two && arrival_take) late_two_takes <= late_two_takes + 1;
      if (hand_on && held_two_q) held_hand_ons <= held_hand_ons + 1;
    end
  end

  final
    $display(
        "release checker, bank %0d: %0d waits taken two cycles late, %0d hand-ons of a held pick",
        BANK,
        late_two_takes,
        held_hand_ons
    );

endmodule

bind bd_trk_release bd_trk_release_chk #(
    .BANK(BANK)
) u_release_chk (
    .clk(clk),
    .rst_n(rst_n),
    .entries(entries),
    .evt(evt),
    .fwd_waiting(fwd_waiting),
    .fwd_addr(fwd_addr),
    .evt_valid(evt_valid),
    .line(line),
    .main_done(main_done),
    .victim_done(victim_done),
    .arrival_take(arrival_take),
    .pick(pick_q),
    .b_valid(b_valid_q),
    .b_remote(b_remote_q),
    .b_addr(b_addr_q),
    .b_main(b_main_q),
    .b_victim(b_victim_q),
    .b_index(b_index_q)
);
