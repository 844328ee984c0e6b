module bd_trk_lock_chk
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_CORES-1:0] alloc_valid,
    input core_req_t [NUM_CORES-1:0] alloc_req,
    input trk_entry_t entries[NUM_TRK],
    input trk_entry_ctl_t ctl[NUM_TRK],
    input logic [NUM_TRK-1:0] main_done_bank[NUM_BANKS],
    input logic [NUM_TRK-1:0] victim_done_bank[NUM_BANKS],
    input logic [NUM_TRK-1:0] handoff_bank[NUM_BANKS]
);

  // request locks, holds that clash with another request's, and holds shared by one fill
  logic [NUM_TRK-1:0] main_hold;
  logic [NUM_TRK-1:0] clash;
  logic [NUM_TRK-1:0] shared;
  logic [NUM_TRK-1:0] record_shared;

  bd_trk_lock_holders #(
      .SERIAL_W(32)
  ) u_holders (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_req(alloc_req),
      .entries(entries),
      .request(),
      .record(),
      .main_hold(main_hold),
      .clash(clash),
      .shared(shared),
      .record_shared(record_shared)
  );

  // release engines: what a hand-on names, and what is left on a woken waiter's line
  logic [NUM_TRK-1:0] main_done;
  logic [NUM_TRK-1:0] victim_done;
  logic [NUM_TRK-1:0] woken;
  logic [NUM_TRK-1:0] left_on_line;

  always_comb begin
    main_done   = '0;
    victim_done = '0;
    woken       = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      main_done   = main_done | main_done_bank[b];
      victim_done = victim_done | victim_done_bank[b];
      woken       = woken | handoff_bank[b];
    end
    for (int e = 0; e < NUM_TRK; e++) begin
      left_on_line[e] = 1'b0;
      for (int f = 0; f < NUM_TRK && woken[e]; f++) begin
        if ((main_hold[f] && entries[f].addr == entries[e].addr) ||
            (entries[f].release_main && entries[f].rel_addr == entries[e].addr && !main_done[f]) ||
            (entries[f].vstate != VIC_NONE && entries[f].victim_addr == entries[e].addr) ||
            (entries[f].release_victim && entries[f].victim_addr == entries[e].addr &&
             !victim_done[f]) || (entries[f].reserved && entries[f].addr == entries[e].addr))
          left_on_line[e] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_hand_on_once :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        main_done_bank[b] | victim_done_bank[b]
    ) <= 1);
    a_wake_one :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(handoff_bank[b]) <= 1);
  end

  for (genvar e = 0; e < NUM_TRK; e++) begin : g_entry
    logic decided;
    logic record_begins;
    logic victim_begins;
    logic victim_record_begins;

    // the entry, its inputs and its hand-ons one cycle back
    logic checked_q;
    logic main_hold_q;
    trk_entry_t last_q;
    trk_entry_ctl_t ctl_q;
    logic decided_q;
    logic main_done_q;
    logic victim_done_q;

    always_ff @(posedge clk) begin
      checked_q <= rst_n;
      main_hold_q <= main_hold[e];
      last_q <= entries[e];
      ctl_q <= ctl[e];
      decided_q <= decided;
      main_done_q <= main_done[e];
      victim_done_q <= victim_done[e];
    end

    assign decided = ctl[e].evt_hit && ctl[e].evt.kind inside {EVT_GRANT, EVT_SNOOP, EVT_MISS} &&
        entries[e].state inside {TRK_QUEUED, TRK_SNP_DONE};
    assign record_begins = entries[e].release_main &&
        !(last_q.release_main && last_q.rel_addr == entries[e].rel_addr);
    assign victim_begins = entries[e].vstate != VIC_NONE &&
        !(last_q.vstate != VIC_NONE && last_q.victim_addr == entries[e].victim_addr);
    assign victim_record_begins = entries[e].release_victim &&
        !(last_q.release_victim && last_q.victim_addr == entries[e].victim_addr);

    // one lock holder on every line, or the holds of one request and its fill's readers
    a_one_holder :
    assert property (@(posedge clk) disable iff (!rst_n) !clash[e])
    else $error("entry %0d holds a line that another request holds: %p", e, entries[e]);

    // a request's lock begins at the bank's decision or at the fill it merged on
    a_lock_begins :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked_q && main_hold[e] && !main_hold_q |->
        decided_q || (last_q.state == TRK_MERGED && ctl_q.fill_merged));
    a_lock_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked_q && main_hold[e] |-> entries[e].addr == last_q.addr);

    // a release record takes over its own request's line with no gap, and ends only
    // when a release engine hands it on
    a_record_begins :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked_q && record_begins |->
        !last_q.release_main && entries[e].rel_addr == last_q.addr &&
        (main_hold_q || last_q.state == TRK_MERGED));
    a_record_fill_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked_q && entries[e].rel_fill_wait && !record_begins |-> last_q.rel_fill_wait);
    a_record_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked_q && last_q.release_main && !entries[e].release_main |-> main_done_q);

    // a victim is locked only by the miss that chose it, and its record follows the eviction
    a_victim_begins :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked_q && victim_begins |->
        decided_q && ctl_q.evt.kind == EVT_MISS && ctl_q.evt.victim_valid &&
        entries[e].victim_addr == ctl_q.evt.victim_addr);
    a_victim_record_begins :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked_q && victim_record_begins |->
        last_q.vstate == VIC_WAIT && !last_q.release_victim &&
        entries[e].victim_addr == last_q.victim_addr);
    a_victim_record_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked_q && last_q.release_victim && !entries[e].release_victim |-> victim_done_q);

    // a hand-on names a held lock, never a record waiting for its fill, and a waiter is
    // woken only once nothing is left on its line
    a_hand_on_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        main_done[e] |-> entries[e].release_main && !entries[e].rel_fill_wait);
    a_victim_hand_on_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        victim_done[e] |-> entries[e].release_victim);
    a_wake_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        woken[e] |-> entries[e].state == TRK_WAIT_LINE && !left_on_line[e]);
  end

  // lines held by the readers of one fill, a granted reader next to the record of
  // another reader or the owner, and a waiter woken by the hand-on of a record
  c_shared_hold :
  cover property (@(posedge clk) disable iff (!rst_n) (shared & ~clash) != '0);
  c_record_shared :
  cover property (@(posedge clk) disable iff (!rst_n) (record_shared & ~clash) != '0);
  c_wake_on_hand_on :
  cover property (@(posedge clk) disable iff (!rst_n) woken != '0 && main_done != '0);

  longint shared_cycles;
  longint record_cycles;
  longint hand_on_wakes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shared_cycles <= 0;
      record_cycles <= 0;
      hand_on_wakes <= 0;
    end else begin
      if ((shared & ~clash) != '0) shared_cycles <= shared_cycles + 1;
      if ((record_shared & ~clash) != '0) record_cycles <= record_cycles + 1;
      if (woken != '0 && main_done != '0) hand_on_wakes <= hand_on_wakes + 1;
    end
  end

  final
    $display(
        "lock checker: %0d cycles with a shared line, %0d with a record shared, %0d wakes at a hand-on",
        shared_cycles,
        record_cycles,
        hand_on_wakes
    );

endmodule

bind bd_tracker bd_trk_lock_chk u_lock_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc.valid),
    .alloc_req(alloc.req),
    .entries(entries),
    .ctl(ctl),
    .main_done_bank(main_done_bank),
    .victim_done_bank(victim_done_bank),
    .handoff_bank(handoff_bank)
);
