module bd_tracker
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bd_trk_alloc_if.trk alloc,
    bd_lookup_if.trk lookup[NUM_BANKS],
    bd_evt_if.listen evt[NUM_BANKS],
    bd_pass_ctl_if.src done[NUM_BANKS],
    bd_pass_ctl_if.src replay[NUM_BANKS],
    bd_snp_if.src snp[NUM_CORES],
    bd_srsp_ctl_if.dst srsp[NUM_CORES],
    bd_snp_data_if.trk snp_data,
    bd_wake_if.trk wake,
    input core_vec_t rsp_full,
    bd_err_if.src err
);

  trk_entry_t entries[NUM_TRK];
  trk_entry_ctl_t ctl[NUM_TRK];

  // bank events
  logic [NUM_BANKS-1:0] evt_valid;
  bank_evt_t evt_data[NUM_BANKS];
  logic [NUM_BANKS-1:0] arrival_take;
  logic [NUM_BANKS-1:0] wbb_take;

  // lock hand-on
  logic [NUM_TRK-1:0] main_done_bank[NUM_BANKS];
  logic [NUM_TRK-1:0] victim_done_bank[NUM_BANKS];
  logic [NUM_TRK-1:0] handoff_bank[NUM_BANKS];
  logic [NUM_FWD-1:0] fwd_handoff_bank[NUM_BANKS];
  logic [NUM_SLOTS-1:0] insert[NUM_BANKS];
  logic [NUM_SLOTS-1:0] older[NUM_SLOTS];
  line_above_t release_line[NUM_BANKS];
  logic [NUM_TRK-1:0] main_match[NUM_BANKS];
  logic [NUM_TRK-1:0] record_match[NUM_BANKS];
  logic [NUM_TRK-1:0] victim_match[NUM_BANKS];
  logic [NUM_BANKS-1:0] merge_closed;
  logic [NUM_TRK-1:0] evt_entry[NUM_BANKS];
  logic [NUM_BANKS-1:0] fill;

  // forward waiters
  logic [NUM_FWD-1:0] fwd_waiting_q;
  logic [NUM_FWD-1:0] fwd_woken_q;
  logic [NUM_FWD-1:0] fwd_all_q;
  line_addr_t fwd_addr_q[NUM_FWD];
  logic [NUM_FWD-1:0] fwd_wake_q;
  logic [NUM_FWD-1:0] fwd_wake_now;
  logic [NUM_BANKS-1:0] owner_missing;

  // write-back buffer retirements
  logic [HISTORY-1:0] retire_valid_q;
  line_addr_t retire_addr_q[HISTORY];

  // registered RAC status
  logic [NUM_RAC-1:0] filling_q;
  logic [NUM_TRK-1:0] served_q;
  logic [NUM_TRK-1:0] served_clear;

  // snoops and responses
  logic [NUM_CORES-1:0] snp_valid;
  snoop_t snp_out[NUM_CORES];
  logic [NUM_CORES-1:0] snp_ready;
  core_vec_t snp_load[NUM_TRK];
  logic [NUM_CORES-1:0] snp_slot_valid;
  trk_idx_t snp_slot_entry[NUM_CORES];
  logic [NUM_CORES-1:0] srsp_valid;
  srsp_ctl_t srsp_data[NUM_CORES];
  logic [NUM_CORES-1:0] srsp_ready;
  core_vec_t snp_count[NUM_TRK];
  logic [NUM_TRK-1:0] grant_ack;
  logic data_write;
  trk_idx_t data_entry;
  core_t data_core;
  logic data_poison;

  // passes
  logic [NUM_BANKS-1:0] replay_valid;
  pass_ctl_t replay_data[NUM_BANKS];
  logic [NUM_BANKS-1:0] replay_ready;
  logic [NUM_BANKS-1:0] done_valid;
  pass_ctl_t done_data[NUM_BANKS];
  logic [NUM_BANKS-1:0] done_ready;
  logic [NUM_TRK-1:0] replay_load;
  logic [NUM_TRK-1:0] replay_back;
  core_vec_t rsp_full_q;
  logic [NUM_TRK-1:0] done_load;
  logic [NUM_TRK-1:0] done_sent;
  logic [NUM_TRK-1:0] done_back;

  // interface arrays to flat signals
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_io
    assign evt_valid[b] = evt[b].valid;
    assign evt_data[b] = evt[b].evt;
    assign replay[b].valid = replay_valid[b];
    assign replay[b].pass = replay_data[b];
    assign replay_ready[b] = replay[b].ready;
    assign done[b].valid = done_valid[b];
    assign done[b].pass = done_data[b];
    assign done_ready[b] = done[b].ready;

    bd_trk_lookup u_lookup (
        .clk(clk),
        .rst_n(rst_n),
        .entries(entries),
        .rac_filling(filling_q),
        .lookup(lookup[b])
    );
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_io
    assign snp[c].valid = snp_valid[c];
    assign snp[c].snp = snp_out[c];
    assign snp_ready[c] = snp[c].ready;
    assign srsp_valid[c] = srsp[c].valid;
    assign srsp_data[c] = srsp[c].srsp;
    assign srsp[c].ready = srsp_ready[c];
  end

  // entries
  for (genvar e = 0; e < NUM_TRK; e++) begin : g_entry
    localparam core_t CORE = core_t'(e / (1 << TXN_ID_W));
    localparam txn_id_t ID = txn_id_t'(e % (1 << TXN_ID_W));

    bank_t home;
    bank_t record_bank;
    bank_t victim_bank;
    logic  main_same;
    logic  record_same;
    logic  victim_same;

    assign home = entries[e].bank;
    assign record_bank = addr_bank(entries[e].rel_addr);
    assign victim_bank = addr_bank(entries[e].victim_addr);

    // Each release engine names only lines of its own bank, so every line that an
    // entry keeps is compared once, with the line of the engine of its bank. Lines of
    // one bank that agree above the bank bits agree in them too.
    assign main_same = entries[e].addr[LINE_ADDR_W-1:BANK_W] == release_line[home];
    assign record_same = entries[e].rel_addr[LINE_ADDR_W-1:BANK_W] == release_line[record_bank];
    assign victim_same = entries[e].victim_addr[LINE_ADDR_W-1:BANK_W] == release_line[victim_bank];

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_match
      assign main_match[b][e]   = main_same && (home == bank_t'(b));
      assign record_match[b][e] = record_same && (record_bank == bank_t'(b));
      assign victim_match[b][e] = victim_same && (victim_bank == bank_t'(b));
    end

    always_comb begin
      ctl[e] = '0;

      // request taken by ingress
      ctl[e].alloc = alloc.valid[CORE] && alloc.req[CORE].id == ID;
      ctl[e].alloc_op = alloc.req[CORE].op;
      ctl[e].alloc_addr = alloc.req[CORE].addr;

      // Every event for an entry comes from the bank of its line, as do the fill of
      // the entry it merged on, its victim and its wake-up, so one bank is selected.
      // The entry reads the event only when the event names it.
      ctl[e].evt_hit = evt_entry[home][e];
      ctl[e].evt = evt_data[home];
      ctl[e].evt.trk = trk_idx_t'(e);
      ctl[e].wait_take = arrival_take[home];
      ctl[e].wbb_take = wbb_take[home];
      ctl[e].merge_closed = merge_closed[home];
      ctl[e].fill_merged = fill[home] && entries[e].state == TRK_MERGED &&
          entries[e].merge_owner == evt_data[home].trk && entries[e].addr == evt_data[home].addr;
      ctl[e].fill_way = evt_data[home].way;
      ctl[e].handoff = handoff_bank[home][e];
      ctl[e].release_victim_done = victim_done_bank[home][e];

      // the release record may be on a line of another bank than the entry's request
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (main_done_bank[b][e]) ctl[e].release_main_done = 1'b1;
      end

      ctl[e].grant_ack = grant_ack[e];
      ctl[e].ack_fill_rac = (entries[e].state == TRK_MERGED) ? entries[e].merge_owner :
          trk_idx_t'(e);

      // the fill that a release record waits for is on the bank of the record's line
      ctl[e].rel_fill_done = fill[record_bank] &&
          trk_idx_t'(evt_data[record_bank].rac) == entries[e].rel_fill_rac &&
          evt_data[record_bank].addr == entries[e].rel_addr;
      ctl[e].rel_fill_way = evt_data[record_bank].way;
      ctl[e].wbb_wake = wake.wbb_retire && wake.wbb_retire_addr == entries[e].addr;
      ctl[e].replay_load = replay_load[e];
      ctl[e].replay_back = replay_back[e];
      ctl[e].done_load = done_load[e];
      ctl[e].done_sent = done_sent[e];
      ctl[e].done_back = done_back[e];
      ctl[e].snp_load = snp_load[e];
      ctl[e].snp_count = snp_count[e];
      ctl[e].data_write = data_write && data_entry == trk_idx_t'(e);
      ctl[e].data_poison = data_poison;
    end

    bd_trk_entry u_entry (
        .clk  (clk),
        .rst_n(rst_n),
        .ctl  (ctl[e]),
        .entry(entries[e])
    );

    // An entry whose GrantAck is taken is shown as it will be in the next cycle, so
    // that a request on its ID can be checked in this one.
    assign alloc.busy[e] = (entries[e].state != TRK_IDLE) && !grant_ack[e];
    assign alloc.rel_main[e] = entries[e].release_main || grant_ack[e];
    assign alloc.rel_addr[e] = grant_ack[e] ? entries[e].addr : entries[e].rel_addr;
    // the RAC answers from its line buffer while the fill pass may still be in the bank
    assign alloc.await_ack[e] = ((entries[e].state == TRK_GRANTED) ||
                                 ((entries[e].state inside {TRK_MISS, TRK_MERGED}) &&
                                  served_q[e])) && !grant_ack[e];
  end

  // release engines and late waiters, one per bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_release
    bd_trk_release #(
        .BANK(b)
    ) u_release (
        .clk(clk),
        .rst_n(rst_n),
        .entries(entries),
        .fwd_waiting(fwd_waiting_q),
        .fwd_addr(fwd_addr_q),
        .fwd_all(fwd_all_q),
        .older(older),
        .rac_filling(wake.rac_filling),
        .main_match(main_match[b]),
        .record_match(record_match[b]),
        .victim_match(victim_match[b]),
        .evt_valid(evt_valid[b]),
        .evt(evt_data[b]),
        .line(release_line[b]),
        .main_done(main_done_bank[b]),
        .victim_done(victim_done_bank[b]),
        .handoff(handoff_bank[b]),
        .fwd_handoff(fwd_handoff_bank[b]),
        .arrival_take(arrival_take[b])
    );

    assign merge_closed[b] = wake.rac_merge_closed[evt_data[b].owner];
    assign fill[b] = evt_valid[b] && (evt_data[b].kind == EVT_FILL_DONE);

    always_comb begin
      for (int e = 0; e < NUM_TRK; e++) begin
        evt_entry[b][e] = evt_valid[b] && (evt_data[b].trk == trk_idx_t'(e)) &&
            (evt_data[b].kind inside {EVT_GRANT, EVT_WAIT, EVT_MERGE, EVT_SNOOP, EVT_MISS,
                                      EVT_EVICT_DONE, EVT_FILL_DONE, EVT_RETRY});
      end
    end

    // a buffer wait decided just before its entry retired replays at once
    always_comb begin
      wbb_take[b] = wake.wbb_retire && wake.wbb_retire_addr == evt_data[b].addr;
      for (int k = 0; k < HISTORY; k++) begin
        if (retire_valid_q[k] && retire_addr_q[k] == evt_data[b].addr) wbb_take[b] = 1'b1;
      end
    end

    // ages are set at a request's first wait and at a forward's first wait
    always_comb begin
      insert[b] = '0;
      for (int e = 0; e < NUM_TRK; e++) begin
        insert[b][e] = evt_valid[b] && evt_data[b].kind == EVT_WAIT &&
            evt_data[b].trk == trk_idx_t'(e) && !entries[e].aged;
      end
      if (evt_valid[b] && evt_data[b].kind == EVT_FWD_RESULT &&
          evt_data[b].fwd_result == FWDR_WAIT && !fwd_woken_q[evt_data[b].fwd])
        insert[b][NUM_TRK+int'(evt_data[b].fwd)] = 1'b1;
    end
  end

  bd_trk_age u_age (
      .clk(clk),
      .rst_n(rst_n),
      .insert(insert),
      .older(older)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_valid_q <= '0;
      for (int k = 0; k < HISTORY; k++) retire_addr_q[k] <= '0;
    end else begin
      retire_valid_q   <= {retire_valid_q[HISTORY-2:0], wake.wbb_retire};
      retire_addr_q[0] <= wake.wbb_retire_addr;
      for (int k = 1; k < HISTORY; k++) retire_addr_q[k] <= retire_addr_q[k-1];
    end
  end

  // forward waiters
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      owner_missing[b] = 1'b0;
      for (int e = 0; e < NUM_TRK; e++) begin
        if (evt_data[b].owner == trk_idx_t'(e) && entries[e].state == TRK_MISS)
          owner_missing[b] = 1'b1;
      end
    end
  end

  always_comb begin
    fwd_wake_now = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      fwd_wake_now = fwd_wake_now | fwd_handoff_bank[b];
      if (evt_valid[b] && evt_data[b].kind == EVT_FWD_RESULT &&
          evt_data[b].fwd_result == FWDR_WAIT && arrival_take[b])
        fwd_wake_now[evt_data[b].fwd] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_waiting_q <= '0;
      fwd_woken_q <= '0;
      fwd_all_q <= '0;
      fwd_wake_q <= '0;
      for (int f = 0; f < NUM_FWD; f++) fwd_addr_q[f] <= '0;
    end else begin
      fwd_wake_q <= fwd_wake_now;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (evt_valid[b] && evt_data[b].kind == EVT_FWD_RESULT) begin
          if (evt_data[b].fwd_result == FWDR_WAIT) begin
            fwd_waiting_q[evt_data[b].fwd] <= !arrival_take[b];
            fwd_addr_q[evt_data[b].fwd] <= evt_data[b].addr;
            // with the line held by a miss or a recall only reads count as servable
            fwd_all_q[evt_data[b].fwd] <= !evt_data[b].owner_is_fwd && !owner_missing[b];
          end else begin
            fwd_waiting_q[evt_data[b].fwd] <= 1'b0;
            fwd_woken_q[evt_data[b].fwd]   <= 1'b0;
          end
        end
      end
      for (int f = 0; f < NUM_FWD; f++) begin
        if (fwd_wake_now[f]) begin
          fwd_waiting_q[f] <= 1'b0;
          fwd_woken_q[f]   <= 1'b1;
        end
      end
    end
  end

  assign wake.fwd_wake = fwd_wake_q;

  // The RAC's fill and served status are taken one cycle late. The served copy is
  // cleared by the same events as the RAC's own, so that a new request never sees
  // the previous one served.
  always_comb begin
    served_clear = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (evt_valid[b] && (evt_data[b].kind inside {EVT_MISS, EVT_MERGE}))
        served_clear[evt_data[b].trk] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling_q <= '0;
      served_q  <= '0;
    end else begin
      filling_q <= wake.rac_filling;
      served_q  <= wake.rac_served & ~served_clear;
    end
  end

  // snoops, responses, passes
  bd_trk_snoop u_snoop (
      .clk(clk),
      .rst_n(rst_n),
      .entries(entries),
      .snp_valid(snp_valid),
      .snp(snp_out),
      .snp_ready(snp_ready),
      .snp_load(snp_load),
      .slot_valid(snp_slot_valid),
      .slot_entry(snp_slot_entry)
  );

  bd_trk_srsp u_srsp (
      .clk(clk),
      .rst_n(rst_n),
      .entries(entries),
      .srsp_valid(srsp_valid),
      .srsp(srsp_data),
      .srsp_ready(srsp_ready),
      .slot_valid(snp_slot_valid),
      .slot_entry(snp_slot_entry),
      .snp_count(snp_count),
      .served(served_q),
      .grant_ack(grant_ack),
      .data_write(data_write),
      .data_entry(data_entry),
      .data_core(data_core),
      .data_poison(data_poison),
      .err_valid(err.valid),
      .err_rec(err.rec)
  );

  assign snp_data.wr_valid = data_write;
  assign snp_data.wr_entry = data_entry;
  assign snp_data.wr_core  = data_core;

  // response buffers full in the cycle before, for the replay and completion picks
  always_ff @(posedge clk) begin
    if (!rst_n) rsp_full_q <= '0;
    else rsp_full_q <= rsp_full;
  end

  bd_trk_pass u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .entries(entries),
      .replay_valid(replay_valid),
      .replay_pass(replay_data),
      .replay_ready(replay_ready),
      .core_full(rsp_full_q),
      .done_valid(done_valid),
      .done_pass(done_data),
      .done_ready(done_ready),
      .data_read(snp_data.rd_valid),
      .data_entry(snp_data.rd_entry),
      .data_load(snp_data.load_valid),
      .data_bank(snp_data.load_bank),
      .data_used(snp_data.load_data),
      .replay_load(replay_load),
      .replay_back(replay_back),
      .done_load(done_load),
      .done_sent(done_sent),
      .done_back(done_back),
      .given_back(alloc.given_back)
  );

endmodule
