module bd_trk_pass
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // each entry is passed whole and only the fields of its passes are read here
    input trk_entry_t entries[NUM_TRK],
    // verilator lint_on UNUSEDSIGNAL
    output logic [NUM_BANKS-1:0] replay_valid,
    output pass_ctl_t replay_pass[NUM_BANKS],
    input logic [NUM_BANKS-1:0] replay_ready,
    input core_vec_t core_full,
    output logic [NUM_BANKS-1:0] done_valid,
    output pass_ctl_t done_pass[NUM_BANKS],
    input logic [NUM_BANKS-1:0] done_ready,
    output logic data_read,
    output trk_idx_t data_entry,
    output logic data_load,
    output bank_t data_bank,
    output logic data_used,
    output logic [NUM_TRK-1:0] replay_load,
    output logic [NUM_TRK-1:0] replay_back,
    output logic [NUM_TRK-1:0] done_load,
    output logic [NUM_TRK-1:0] done_sent,
    output logic [NUM_TRK-1:0] done_back,
    output core_vec_t given_back
);

  localparam int NUM_IDS = 1 << TXN_ID_W;

  logic [NUM_TRK-1:0] replay_load_bank [NUM_BANKS];
  logic [NUM_TRK-1:0] replay_back_bank [NUM_BANKS];
  logic [NUM_TRK-1:0] replay_taken_bank[NUM_BANKS];
  logic [NUM_TRK-1:0] done_sent_bank   [NUM_BANKS];
  logic [NUM_TRK-1:0] done_back_bank   [NUM_BANKS];
  logic [NUM_TRK-1:0] replay_taken;
  logic [NUM_TRK-1:0] back_next;
  logic [NUM_TRK-1:0] back_q;

  // replays, one slot per bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_replay
    logic [NUM_TRK-1:0] want;
    logic [NUM_TRK-1:0] gnt;
    trk_idx_t gnt_idx;
    logic gnt_valid;
    logic load;
    logic back;
    logic valid_q;
    pass_ctl_t pass_q;

    // entries of cores whose response buffer was full wait their turn
    always_comb begin
      for (int e = 0; e < NUM_TRK; e++) begin
        want[e] = (entries[e].state == TRK_REPLAY) && (entries[e].bank == bank_t'(b)) &&
            !core_full[e>>TXN_ID_W];
      end
    end

    // a replay of a full core that the bank refuses goes back to its entry
    assign back = valid_q && !replay_ready[b] && core_full[pass_q.trk[TRK_W-1-:CORE_W]];
    assign replay_back_bank[b] = back ? NUM_TRK'(1) << pass_q.trk : '0;
    assign replay_taken_bank[b] = (valid_q && replay_ready[b]) ? NUM_TRK'(1) << pass_q.trk : '0;

    bd_rr_arb #(
        .N(NUM_TRK)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(want),
        .advance(load),
        .gnt(gnt),
        .gnt_idx(gnt_idx),
        .gnt_valid(gnt_valid)
    );

    assign load = gnt_valid && (!valid_q || replay_ready[b] || back);
    assign replay_load_bank[b] = load ? gnt : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
        pass_q  <= '0;
      end else if (load) begin
        valid_q <= 1'b1;
        pass_q <= '0;
        pass_q.kind <= PASS_REQ;
        pass_q.addr <= entries[gnt_idx].addr;
        pass_q.trk <= gnt_idx;
        pass_q.op <= entries[gnt_idx].op;
        pass_q.replay <= 1'b1;
        pass_q.rac <= rac_idx_t'(gnt_idx);
      end else if (replay_ready[b] || back) begin
        valid_q <= 1'b0;
      end
    end

    assign replay_valid[b] = valid_q;
    assign replay_pass[b]  = pass_q;
  end

  // completions: one buffer read a cycle feeds the slot of the entry's bank, and
  // the buffer loads the line into that bank's data register with the slot
  logic [NUM_TRK-1:0] done_want;
  logic [NUM_TRK-1:0] done_gnt;
  trk_idx_t done_idx;
  logic done_pick;
  logic load_valid_q;
  bank_t load_bank_q;
  pass_ctl_t load_pass_q;
  logic [NUM_BANKS-1:0] slot_valid_q;
  pass_ctl_t slot_q[NUM_BANKS];
  logic [NUM_BANKS-1:0] slot_free;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      slot_free[b] = !slot_valid_q[b] && !(load_valid_q && load_bank_q == bank_t'(b));
    end
    for (int e = 0; e < NUM_TRK; e++) begin
      done_want[e] = slot_free[entries[e].bank] &&
          ((entries[e].vstate == VIC_EVICT) ||
           ((entries[e].state == TRK_SNOOP) && (entries[e].pending == '0) &&
            (entries[e].timer == '0) && !core_full[e>>TXN_ID_W]));
    end
  end

  bd_rr_arb #(
      .N(NUM_TRK)
  ) u_done_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(done_want),
      .advance(done_pick),
      .gnt(done_gnt),
      .gnt_idx(done_idx),
      .gnt_valid(done_pick)
  );

  assign data_read  = done_pick;
  assign data_entry = done_idx;
  assign done_load  = done_gnt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
      load_bank_q  <= '0;
      load_pass_q  <= '0;
    end else begin
      load_valid_q <= done_pick;
      load_bank_q <= entries[done_idx].bank;
      load_pass_q <= '0;
      load_pass_q.kind <= (entries[done_idx].vstate == VIC_EVICT) ? PASS_EVICT : PASS_SNPDONE;
      load_pass_q.addr <= (entries[done_idx].vstate == VIC_EVICT) ?
          entries[done_idx].victim_addr : entries[done_idx].addr;
      load_pass_q.trk <= done_idx;
      load_pass_q.op <= entries[done_idx].op;
      load_pass_q.rac <= rac_idx_t'(done_idx);
      load_pass_q.way <= entries[done_idx].victim_way;
      load_pass_q.cores <= entries[done_idx].snooped;
      load_pass_q.has_data <= entries[done_idx].has_data;
      load_pass_q.dirty <= entries[done_idx].dirty;
      load_pass_q.poison <= entries[done_idx].poison;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_done
    logic [NUM_TRK-1:0] slot_trk_onehot;
    logic back;

    // a completion of a full core that the bank refuses goes back to its entry
    assign back = slot_valid_q[b] && !done_ready[b] && (slot_q[b].kind == PASS_SNPDONE) &&
        core_full[slot_q[b].trk[TRK_W-1-:CORE_W]];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_valid_q[b] <= 1'b0;
        slot_q[b] <= '0;
      end else if (load_valid_q && load_bank_q == bank_t'(b)) begin
        slot_valid_q[b] <= 1'b1;
        slot_q[b] <= load_pass_q;
      end else if (done_ready[b] || back) begin
        slot_valid_q[b] <= 1'b0;
      end
    end

    assign slot_trk_onehot = NUM_TRK'(1) << slot_q[b].trk;
    assign done_sent_bank[b] = (slot_valid_q[b] && done_ready[b]) ? slot_trk_onehot : '0;
    assign done_back_bank[b] = back ? slot_trk_onehot : '0;
    assign done_valid[b] = slot_valid_q[b];
    assign done_pass[b] = slot_q[b];
  end

  assign data_load = load_valid_q;
  assign data_bank = load_bank_q;
  assign data_used = load_pass_q.has_data;

  always_comb begin
    replay_load  = '0;
    replay_back  = '0;
    replay_taken = '0;
    done_sent    = '0;
    done_back    = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      replay_load  = replay_load | replay_load_bank[b];
      replay_back  = replay_back | replay_back_bank[b];
      replay_taken = replay_taken | replay_taken_bank[b];
      done_sent    = done_sent | done_sent_bank[b];
      done_back    = done_back | done_back_bank[b];
    end
  end

  // Ingress holds the new requests of a core while a pass of it that went back
  // waits for the bank. The banks pick new requests on the current rsp_full and
  // the loads here use the copy of the cycle before, so without the hold the
  // core's own requests could take every slot that the pass waits for.
  assign back_next = (back_q | replay_back | done_back) & ~(replay_taken | done_sent);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      back_q <= '0;
      given_back <= '0;
    end else begin
      back_q <= back_next;
      for (int c = 0; c < NUM_CORES; c++) begin
        given_back[c] <= |back_next[c*NUM_IDS+:NUM_IDS];
      end
    end
  end

endmodule
