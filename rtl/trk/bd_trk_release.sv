module bd_trk_release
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
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_FWD-1:0] fwd_waiting,
    input line_addr_t fwd_addr[NUM_FWD],
    input logic [NUM_FWD-1:0] fwd_all,
    input logic [NUM_SLOTS-1:0] older[NUM_SLOTS],
    input logic [NUM_RAC-1:0] rac_filling,
    input logic [NUM_TRK-1:0] main_match,
    input logic [NUM_TRK-1:0] record_match,
    input logic [NUM_TRK-1:0] victim_match,
    input logic evt_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only the fields that name a forward result or a wait are read here
    input bank_evt_t evt,
    // verilator lint_on UNUSEDSIGNAL
    output line_above_t line,
    output logic [NUM_TRK-1:0] main_done,
    output logic [NUM_TRK-1:0] victim_done,
    output logic [NUM_TRK-1:0] handoff,
    output logic [NUM_FWD-1:0] fwd_handoff,
    output logic arrival_take
);

  localparam int TOKENS = 2 * NUM_TRK;
  localparam bank_t THIS_BANK = bank_t'(BANK);

  typedef struct packed {
    logic valid;
    line_addr_t addr;
    logic open;
    logic fwd_open;
    logic only;
    trk_idx_t holder;
  } history_t;

  // stage A: pick one released lock of this bank
  logic fwd_final;
  logic went_remote;
  logic event_line;
  logic [TOKENS-1:0] tokens;
  logic [TOKENS-1:0] token_gnt;
  logic [NUM_TRK-1:0] b_main_token;
  logic [NUM_TRK-1:0] b_victim_token;

  // stage S: the picked lock's line
  logic [TOKENS-1:0] pick_q;
  logic pick_main;
  logic pick_victim;
  trk_idx_t pick_index;
  line_addr_t pick_addr;

  // stage B: hand the line on
  logic b_valid_q;
  logic b_remote_q;
  line_addr_t b_addr_q;
  logic b_main_q;
  logic b_victim_q;
  trk_idx_t b_index_q;

  assign fwd_final = evt_valid && (evt.kind == EVT_FWD_RESULT) && is_fwd_final(evt.fwd_result);

  // a line that goes to the home turns remote, and a forward must not wait on it any longer
  assign went_remote = evt_valid && (evt.kind == EVT_MISS);

  // a finished forward or a miss takes stage S ahead of the pick, at most one a cycle
  assign event_line = fwd_final || went_remote;

  assign b_main_token = b_main_q ? (NUM_TRK'(1) << b_index_q) : '0;
  assign b_victim_token = b_victim_q ? (NUM_TRK'(1) << b_index_q) : '0;

  // a lock in stage S or B is not offered again
  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      tokens[e] = entries[e].release_main && !entries[e].rel_fill_wait &&
          (addr_bank(entries[e].rel_addr) == THIS_BANK) && !pick_q[e] && !b_main_token[e];
      tokens[NUM_TRK+e] = entries[e].release_victim && (entries[e].bank == THIS_BANK) &&
          !pick_q[NUM_TRK+e] && !b_victim_token[e];
    end
  end

  bd_rr_arb #(
      .N(TOKENS)
  ) u_token_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(tokens),
      .advance(!event_line),
      .gnt(token_gnt),
      // verilator lint_off PINCONNECTEMPTY
      // the one-hot grant is registered whole
      .gnt_idx(),
      .gnt_valid()
      // verilator lint_on PINCONNECTEMPTY
  );

  // the pick waits in its register while an event takes stage S
  always_ff @(posedge clk) begin
    if (!rst_n) pick_q <= '0;
    else if (!event_line) pick_q <= token_gnt;
  end

  always_comb begin
    pick_main   = pick_q[NUM_TRK-1:0] != '0;
    pick_victim = pick_q[TOKENS-1:NUM_TRK] != '0;
    pick_index  = '0;
    pick_addr   = '0;
    for (int e = 0; e < NUM_TRK; e++) begin
      if (pick_q[e] || pick_q[NUM_TRK+e]) pick_index = pick_index | trk_idx_t'(e);
      if (pick_q[e]) pick_addr = pick_addr | entries[e].rel_addr;
      if (pick_q[NUM_TRK+e]) pick_addr = pick_addr | entries[e].victim_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q  <= 1'b0;
      b_remote_q <= 1'b0;
      b_addr_q   <= '0;
      b_main_q   <= 1'b0;
      b_victim_q <= 1'b0;
      b_index_q  <= '0;
    end else begin
      b_valid_q  <= event_line || pick_main || pick_victim;
      b_remote_q <= went_remote;
      b_addr_q   <= event_line ? evt.addr : pick_addr;
      b_main_q   <= !event_line && pick_main;
      b_victim_q <= !event_line && pick_victim;
      b_index_q  <= pick_index;
    end
  end

  // stage B: what still holds the line, and who waits for it
  logic [NUM_TRK-1:0] main_held;
  logic [NUM_TRK-1:0] record_held;
  logic [NUM_TRK-1:0] victim_held;
  logic [NUM_TRK-1:0] still_held;
  logic [NUM_TRK-1:0] held_local;
  logic [NUM_TRK-1:0] reserved;
  logic [NUM_TRK-1:0] waiting;
  logic [NUM_FWD-1:0] fwd_match;
  logic [NUM_TRK-1:0] oldest;
  logic [NUM_FWD-1:0] fwd_oldest;
  logic [NUM_FWD-1:0] fwd_blocked;
  logic hard_left;
  logic local_left;
  logic only_remote;
  logic soft_left;
  trk_idx_t soft_holder;
  logic act;
  logic fwd_go;
  logic free_now;
  logic soft_only;

  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      main_held[e] = holds_line(entries[e].state) && main_match[e];
      record_held[e] = entries[e].release_main && record_match[e] &&
          !(b_main_q && b_index_q == trk_idx_t'(e));
      victim_held[e] = holds_victim(entries[e].vstate, entries[e].release_victim) &&
          victim_match[e] && !(b_victim_q && b_index_q == trk_idx_t'(e));
      still_held[e] = main_held[e] || record_held[e] || victim_held[e];
      // a miss whose answer has not come holds the line in a remote phase
      held_local[e] = record_held[e] || victim_held[e] ||
          (main_held[e] && !((entries[e].state == TRK_MISS) && !rac_filling[e]));
      reserved[e] = entries[e].reserved && main_match[e];
      waiting[e] = (entries[e].state == TRK_WAIT_LINE) && main_match[e];
    end
    for (int f = 0; f < NUM_FWD; f++) fwd_match[f] = fwd_waiting[f] && fwd_addr[f] == b_addr_q;
  end

  // oldest tracker waiter, oldest forward waiter
  bd_trk_oldest #(
      .N(NUM_TRK),
      .SLOTS(NUM_SLOTS)
  ) u_oldest (
      .waiting(waiting),
      .older  (older),
      .oldest (oldest)
  );

  always_comb begin
    for (int f = 0; f < NUM_FWD; f++) begin
      fwd_oldest[f]  = fwd_match[f];
      fwd_blocked[f] = 1'b0;
      for (int g = 0; g < NUM_FWD; g++) begin
        if (fwd_match[g] && older[NUM_TRK+g][NUM_TRK+f]) fwd_oldest[f] = 1'b0;
      end
      // a forward lets the older waiters it found servable go first
      for (int j = 0; j < NUM_TRK; j++) begin
        if (waiting[j] && older[j][NUM_TRK+f] && (fwd_all[f] || entries[j].op == REQ_RDS))
          fwd_blocked[f] = 1'b1;
      end
    end
  end

  assign hard_left = still_held != '0;
  assign local_left = held_local != '0;
  assign soft_left = reserved != '0;
  assign soft_holder = first_index(reserved);
  assign act = b_valid_q && !b_remote_q && !hard_left && !soft_left;
  assign fwd_go = (fwd_oldest & ~fwd_blocked) != '0;
  assign free_now = act && (waiting == '0) && (fwd_match == '0);
  assign soft_only = b_valid_q && !b_remote_q && !hard_left && soft_left;

  // forwards never wait on a remote phase, so they go as soon as only a miss is left
  assign only_remote = b_valid_q && !b_remote_q && hard_left && !local_left && !soft_left;

  assign handoff = (act && !fwd_go) ? oldest : '0;
  assign fwd_handoff = ((b_valid_q && b_remote_q) || only_remote) ? fwd_match :
      (act && fwd_go) ? fwd_oldest : '0;
  assign line = b_addr_q[LINE_ADDR_W-1:BANK_W];
  assign main_done = (b_valid_q && b_main_q) ? (NUM_TRK'(1) << b_index_q) : '0;
  assign victim_done = (b_valid_q && b_victim_q) ? (NUM_TRK'(1) << b_index_q) : '0;

  // late waiters: a wait decided from a lookup that saw a lock released since
  history_t history_q[HISTORY];
  logic arrival;
  logic arrival_trk;
  logic current_same;
  logic current_take;
  logic [HISTORY-1:0] history_take;

  assign arrival = evt_valid && (((evt.kind == EVT_WAIT) && !is_wbb_wait(
      evt.trk, evt.owner, evt.owner_is_fwd
  )) || ((evt.kind == EVT_FWD_RESULT) && (evt.fwd_result == FWDR_WAIT)));
  assign arrival_trk = evt.kind == EVT_WAIT;
  assign current_same = b_valid_q && b_addr_q == evt.addr;
  assign current_take = free_now || (soft_only && arrival_trk && soft_holder == evt.trk) ||
      ((only_remote || b_remote_q) && !arrival_trk);

  always_comb begin
    for (int k = 0; k < HISTORY; k++) begin
      history_take[k] = history_q[k].valid && history_q[k].addr == evt.addr &&
          ((history_q[k].open &&
            (!history_q[k].only || (arrival_trk && history_q[k].holder == evt.trk))) ||
           (history_q[k].fwd_open && !arrival_trk));
    end
  end

  assign arrival_take = arrival && (current_same ? current_take : (history_take != '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < HISTORY; k++) history_q[k] <= '0;
    end else begin
      history_q[0].valid <= b_valid_q;
      history_q[0].addr <= b_addr_q;
      history_q[0].open <= (free_now || soft_only) && !(arrival && current_same && current_take);
      history_q[0].fwd_open <= only_remote || b_remote_q;
      history_q[0].only <= soft_only;
      history_q[0].holder <= soft_holder;
      for (int k = 1; k < HISTORY; k++) begin
        history_q[k] <= history_q[k-1];
        // a newer release of the same line, or a late waiter, uses the entry up
        if ((b_valid_q && history_q[k-1].addr == b_addr_q) ||
            (arrival_take && !current_same && history_take[k-1] && arrival_trk))
          history_q[k].open <= 1'b0;
        if (b_valid_q && history_q[k-1].addr == b_addr_q) history_q[k].fwd_open <= 1'b0;
      end
    end
  end

endmodule
