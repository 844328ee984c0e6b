module bd_trk_late_wait
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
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
    input logic [NUM_TRK-1:0] main_done,
    input logic [NUM_TRK-1:0] victim_done,
    input logic arrival_take,
    output logic hand_on,
    output logic event_line,
    output logic late,
    output logic late_two
);

  // a hand-on that leaves its line with no lock, reservation or waiter
  line_addr_t hand_on_addr;
  logic [NUM_TRK-1:0] held;
  logic [NUM_TRK-1:0] queued;
  logic [NUM_FWD-1:0] fwd_busy;
  logic line_free;

  always_comb begin
    hand_on = (main_done | victim_done) != '0;
    hand_on_addr = '0;
    for (int e = 0; e < NUM_TRK; e++) begin
      if (main_done[e]) hand_on_addr = hand_on_addr | entries[e].rel_addr;
      if (victim_done[e]) hand_on_addr = hand_on_addr | entries[e].victim_addr;
    end
    for (int e = 0; e < NUM_TRK; e++) begin
      held[e] = (holds_line(entries[e].state) && entries[e].addr == hand_on_addr) ||
          (entries[e].release_main && entries[e].rel_addr == hand_on_addr && !main_done[e]) ||
          (entries[e].vstate != VIC_NONE && entries[e].victim_addr == hand_on_addr) ||
          (entries[e].release_victim && entries[e].victim_addr == hand_on_addr && !victim_done[e]);
      queued[e] = (entries[e].reserved || entries[e].state == TRK_WAIT_LINE) &&
          entries[e].addr == hand_on_addr;
    end
    for (int f = 0; f < NUM_FWD; f++) fwd_busy[f] = fwd_waiting[f] && fwd_addr[f] == hand_on_addr;
    line_free = hand_on && held == '0 && queued == '0 && fwd_busy == '0;
  end

  // waits on a line, and the events that take stage S
  logic arrival;
  logic taken;
  logic fwd_final;
  logic event_line_q;
  line_addr_t event_addr_q;

  assign arrival = evt_valid && (((evt.kind == EVT_WAIT) && !is_wbb_wait(
      evt.trk, evt.owner, evt.owner_is_fwd
  )) || ((evt.kind == EVT_FWD_RESULT) && (evt.fwd_result == FWDR_WAIT)));
  assign taken = arrival && arrival_take;
  assign fwd_final = evt_valid && (evt.kind == EVT_FWD_RESULT) && is_fwd_final(evt.fwd_result);
  assign event_line = fwd_final || (evt_valid && (evt.kind == EVT_MISS));

  // Lines left free by the hand-ons of the last two cycles. A line drops out once stage B
  // names it again or a wait on it is taken, since the engine then no longer keeps it open.
  logic [1:0] free_q;
  line_addr_t free_addr_q[2];

  always_ff @(posedge clk) begin
    event_line_q <= rst_n && event_line;
    event_addr_q <= evt.addr;
    free_q[0] <= rst_n && line_free && !(taken && evt.addr == hand_on_addr);
    free_addr_q[0] <= hand_on_addr;
    free_q[1] <= rst_n && free_q[0] && !(taken && evt.addr == free_addr_q[0]) &&
        !(hand_on && hand_on_addr == free_addr_q[0]) &&
        !(event_line_q && event_addr_q == free_addr_q[0]);
    free_addr_q[1] <= free_addr_q[0];
  end

  // a wait on such a line, and one whose line was left free two cycles back only
  assign late = arrival && !(event_line_q && event_addr_q == evt.addr) &&
      ((line_free && hand_on_addr == evt.addr) || (free_q[0] && free_addr_q[0] == evt.addr) ||
       (free_q[1] && free_addr_q[1] == evt.addr));
  assign late_two = free_q[1] && free_addr_q[1] == evt.addr &&
      !(free_q[0] && free_addr_q[0] == evt.addr);

endmodule
