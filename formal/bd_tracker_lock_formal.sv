module bd_tracker_lock_formal
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_CORES-1:0] alloc_valid,
    input core_req_t [NUM_CORES-1:0] alloc_free,
    input logic [NUM_CORES-1:0][1:0] alloc_line,
    input logic [NUM_BANKS-1:0] evt_valid,
    input bank_evt_t evt_free[NUM_BANKS],
    input logic [NUM_BANKS-1:0] evt_high,
    input logic [NUM_BANKS-1:0] victim_high,
    input logic [NUM_BANKS-1:0] issue,
    input logic [NUM_BANKS-1:0] issue_high,
    input logic [NUM_BANKS-1:0] p1_hold,
    input logic [NUM_BANKS-1:0] replay_ready,
    input core_vec_t rsp_full,
    input logic [NUM_BANKS-1:0] done_ready,
    input logic [NUM_CORES-1:0] snp_ready,
    input logic [NUM_CORES-1:0] srsp_valid,
    input srsp_ctl_t srsp_free[NUM_CORES],
    input logic [NUM_CORES-1:0][1:0] srsp_line,
    input logic wbb_retire,
    input logic [1:0] wbb_line,
    input logic [NUM_TRK-1:0] rac_filling,
    input logic [NUM_TRK-1:0] rac_served,
    input logic [NUM_TRK-1:0] rac_merge_closed
);

  // Two lines of one set in bank 1 and two of one set in bank 2. The tracker compares
  // lines for equality, by bank and by set, so these stand for all of them.
  localparam line_addr_t LINE[4] = '{
      make_addr(bank_t'(1), '0, tag_t'(0)),
      make_addr(bank_t'(1), '0, tag_t'(1)),
      make_addr(bank_t'(2), '0, tag_t'(0)),
      make_addr(bank_t'(2), '0, tag_t'(1))
  };

  function automatic line_addr_t bank_line(input int bank, input logic high);
    bank_line = (bank == 1) ? LINE[{1'b0, high}] : LINE[{1'b1, high}];
  endfunction

  bd_trk_alloc_if alloc ();
  bd_lookup_if lookup[NUM_BANKS] ();
  bd_evt_if evt[NUM_BANKS] ();
  bd_pass_ctl_if done[NUM_BANKS] ();
  bd_pass_ctl_if replay[NUM_BANKS] ();
  bd_snp_if snp[NUM_CORES] ();
  bd_srsp_ctl_if srsp[NUM_CORES] ();
  bd_snp_data_if snp_data ();
  bd_wake_if wake ();
  bd_err_if err ();

  bd_tracker u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc),
      .lookup(lookup),
      .evt(evt),
      .done(done),
      .replay(replay),
      .snp(snp),
      .srsp(srsp),
      .snp_data(snp_data),
      .wake(wake),
      .rsp_full(rsp_full),
      .err(err)
  );

  // the entries as the tracker keeps them
  trk_entry_t entries[NUM_TRK];

  for (genvar e = 0; e < NUM_TRK; e++) begin : g_view
    assign entries[e] = u_tracker.entries[e];
  end

  // ingress, cores, write-back buffer and RAC
  always_comb begin
    alloc.valid = alloc_valid;
    for (int c = 0; c < NUM_CORES; c++) begin
      alloc.req[c] = alloc_free[c];
      alloc.req[c].core = core_t'(c);
      alloc.req[c].addr = LINE[alloc_line[c]];
    end
    wake.wbb_retire = wbb_retire;
    wake.wbb_retire_addr = LINE[wbb_line];
    wake.rac_filling = NUM_RAC'(rac_filling);
    wake.rac_served = rac_served;
    wake.rac_merge_closed = NUM_RAC'(rac_merge_closed);
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    always_comb begin
      snp[c].ready = snp_ready[c];
      srsp[c].valid = srsp_valid[c];
      srsp[c].srsp = srsp_free[c];
      srsp[c].srsp.core = core_t'(c);
      srsp[c].srsp.addr = LINE[srsp_line[c]];
    end
  end

  // bank events, each on a line of its own bank
  bank_evt_t event_of[NUM_BANKS];
  logic [NUM_BANKS-1:0] lookup_hit;
  trk_idx_t lookup_owner[NUM_BANKS];

  // P1 of each bank as the bank loads it, which the tracker copies
  logic [NUM_BANKS-1:0] p1_valid_q;
  line_addr_t p1_addr_q[NUM_BANKS];
  logic [NUM_BANKS-1:0] p1_held;
  logic [NUM_BANKS-1:0] p1_load;
  logic [NUM_BANKS-1:0] p1_next_valid;
  line_addr_t p1_next_addr[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    always_comb begin
      event_of[b] = evt_free[b];
      event_of[b].addr = bank_line(b, evt_high[b]);
      event_of[b].victim_addr = bank_line(b, victim_high[b]);
      evt[b].valid = evt_valid[b];
      evt[b].evt = event_of[b];
      evt[b].p2_valid = 1'b0;
      evt[b].p2_evt = '0;
      replay[b].ready = replay_ready[b];
      done[b].ready = done_ready[b];
    end

    // P0 issues only while P1 is free or moving on; banks 0 and 3 stay empty
    always_comb begin
      p1_held[b] = p1_valid_q[b] && p1_hold[b];
      p1_load[b] = rst_n && (b == 1 || b == 2) && issue[b] && !p1_held[b];
      p1_next_valid[b] = p1_load[b] || p1_held[b];
      p1_next_addr[b] = bank_line(b, issue_high[b]);
      lookup[b].p1_load = p1_load[b];
      lookup[b].p1_next_addr = p1_next_addr[b];
      lookup[b].p1_next_valid = p1_next_valid[b];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) p1_valid_q[b] <= 1'b0;
      else p1_valid_q[b] <= p1_next_valid[b];
      if (p1_load[b]) p1_addr_q[b] <= p1_next_addr[b];
    end

    assign lookup_hit[b]   = lookup[b].trk_hit;
    assign lookup_owner[b] = lookup[b].trk_owner;
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  function automatic logic [1:0] line_index(input line_addr_t addr);
    line_index = '0;
    for (int k = 0; k < 4; k++) if (LINE[k] == addr) line_index = 2'(k);
  endfunction

  // any hold on a line: a request lock, a release record, a victim lock or its record
  function automatic logic held(input trk_entry_t entry, input line_addr_t addr);
    held = (holds_line(entry.state) && entry.addr == addr) ||
        (entry.release_main && entry.rel_addr == addr) ||
        (holds_victim(entry.vstate, entry.release_victim) && entry.victim_addr == addr);
  endfunction

  // misses the RAC has yet to fill, by entry and line
  logic [NUM_TRK-1:0][3:0] due_q;
  logic [NUM_BANKS-1:0] decided;
  logic [NUM_BANKS-1:0] missed;
  logic [NUM_BANKS-1:0] filled;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      decided[b] = evt_valid[b] && event_of[b].kind inside {EVT_GRANT, EVT_SNOOP, EVT_MISS} &&
          entries[event_of[b].trk].state inside {TRK_QUEUED, TRK_SNP_DONE};
      missed[b] = decided[b] && event_of[b].kind == EVT_MISS;
      filled[b] = evt_valid[b] && event_of[b].kind == EVT_FILL_DONE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (missed[b]) due_q[event_of[b].trk][line_index(event_of[b].addr)] <= 1'b1;
        if (filled[b]) due_q[event_of[b].trk][line_index(event_of[b].addr)] <= 1'b0;
      end
    end
  end

  // Contracts of the parts around the tracker. Ingress takes a request only for an
  // entry that the tracker shows free, never on the line of that entry's release
  // record. The RAC answers a core early only once the entry's victim is out, and
  // fills only a miss it was sent, once, naming the missing entry as trk and rac. Each
  // bank reports events on lines of its own bank, for an entry whose pass it decoded,
  // and decides a grant, snoop or miss only for the line in its P1 and when the
  // tracker's lookup of it names no other holder, a victim only on a line nobody
  // holds, and a merge only onto an owner that still holds the reader's line by its
  // miss or its waiting record.
  always_comb begin
    if (!started_q) assume (!rst_n);

    for (int c = 0; c < NUM_CORES; c++) begin
      if (alloc_valid[c]) begin
        assume (!alloc.busy[{core_t'(c), alloc.req[c].id}]);
        assume (!(alloc.rel_main[{core_t'(c), alloc.req[c].id}] &&
                  alloc.rel_addr[{core_t'(c), alloc.req[c].id}] == alloc.req[c].addr));
      end
    end

    for (int e = 0; e < NUM_TRK; e++) begin
      if (rac_served[e]) assume (entries[e].vstate == VIC_NONE);
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      trk_entry_t target;
      trk_entry_t owner;
      target = entries[event_of[b].trk];
      owner  = entries[event_of[b].owner];
      // banks 0 and 3 hold none of the lines
      if (b != 1 && b != 2) assume (!evt_valid[b]);
      if (evt_valid[b]) begin
        assume (event_of[b].kind <= EVT_DONE);
        case (event_of[b].kind)
          EVT_GRANT, EVT_SNOOP, EVT_MISS: begin
            assume (target.state inside {TRK_QUEUED, TRK_SNP_DONE});
            assume (target.addr == event_of[b].addr);
            assume (p1_valid_q[b] && p1_addr_q[b] == event_of[b].addr);
            assume (!lookup_hit[b] || lookup_owner[b] == event_of[b].trk);
          end
          EVT_WAIT: begin
            assume (target.state == TRK_QUEUED);
            assume (target.addr == event_of[b].addr);
          end
          EVT_MERGE: begin
            assume (target.state == TRK_QUEUED);
            assume (target.addr == event_of[b].addr);
            if (!rac_merge_closed[event_of[b].owner]) begin
              assume (event_of[b].owner != event_of[b].trk);
              assume (due_q[event_of[b].owner][line_index(event_of[b].addr)]);
              assume ((owner.state == TRK_MISS && owner.addr == event_of[b].addr) ||
                      (owner.release_main && owner.rel_fill_wait &&
                       owner.rel_addr == event_of[b].addr));
            end
          end
          EVT_RETRY: begin
            assume (target.bank == bank_t'(b));
            assume (target.state inside {TRK_QUEUED, TRK_SNP_DONE} || target.vstate == VIC_WAIT);
          end
          EVT_EVICT_DONE: begin
            assume (target.bank == bank_t'(b));
            assume (target.vstate == VIC_WAIT);
          end
          EVT_FILL_DONE: begin
            assume (event_of[b].rac == rac_idx_t'(event_of[b].trk));
            assume (due_q[event_of[b].trk][line_index(event_of[b].addr)]);
            if (target.state == TRK_MISS && target.addr == event_of[b].addr)
              assume (target.vstate == VIC_NONE);
          end
          default: ;
        endcase
        if (missed[b]) begin
          assume (!due_q[event_of[b].trk][line_index(event_of[b].addr)]);
          if (event_of[b].victim_valid) begin
            assume (event_of[b].victim_addr != event_of[b].addr);
            for (int f = 0; f < NUM_TRK; f++) assume (!held(entries[f], event_of[b].victim_addr));
          end
        end
      end
    end
  end

  // Holds of one line by two requests. The request count wraps at four to keep the
  // state small, so holds four requests of one entry apart would pass for one request.
  localparam int SERIAL_W = 2;

  typedef struct packed {
    trk_idx_t entry;
    logic [SERIAL_W-1:0] serial;
  } request_t;

  request_t request[NUM_TRK];
  request_t record[NUM_TRK];
  logic [NUM_TRK-1:0] clash;

  bd_trk_lock_holders #(
      .SERIAL_W(SERIAL_W)
  ) u_holders (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_req(alloc.req),
      .entries(entries),
      .request(request),
      .record(record),
      .main_hold(),
      .clash(clash),
      .shared(),
      .record_shared()
  );

  logic checking;

  assign checking = started_q && rst_n;

  a_one_holder :
  assert property (@(posedge clk) !checking || clash == '0);

  // The invariants below make the property inductive. They are those of the entry,
  // merge and release proofs, with the merged reader tied to its owner's request.
  logic [  NUM_TRK-1:0] entry_ok;
  logic [  NUM_TRK-1:0] merged_ok;
  logic [  NUM_TRK-1:0] due_ok;
  logic [  NUM_TRK-1:0] lines_ok;

  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      trk_entry_t owner;
      owner = entries[entries[e].merge_owner];
      entry_ok[e] = (entries[e].vstate == VIC_NONE ||
                     (entries[e].state == TRK_MISS && !entries[e].release_victim)) &&
          (!entries[e].release_victim || entries[e].state inside {TRK_MISS, TRK_GRANTED}) &&
          (entries[e].state == TRK_IDLE || !entries[e].release_main ||
           entries[e].rel_addr != entries[e].addr) &&
          (!entries[e].rel_fill_wait || entries[e].release_main) &&
          (!u_tracker.served_q[e] || entries[e].vstate == VIC_NONE);
      lines_ok[e] = (entries[e].state == TRK_IDLE ||
                     (entries[e].addr inside {LINE[0], LINE[1], LINE[2], LINE[3]} &&
                      entries[e].bank == addr_bank(entries[e].addr))) &&
          (!entries[e].release_main ||
           entries[e].rel_addr inside {LINE[0], LINE[1], LINE[2], LINE[3]}) &&
          (!holds_victim(entries[e].vstate, entries[e].release_victim) ||
           entries[e].victim_addr inside {LINE[0], LINE[1], LINE[2], LINE[3]});
      due_ok[e] = 1'b1;
      for (int k = 0; k < 4; k++) begin
        if (due_q[e][k] && !(entries[e].state == TRK_MISS && entries[e].addr == LINE[k]) &&
            !(entries[e].release_main && entries[e].rel_fill_wait &&
              entries[e].rel_addr == LINE[k] && entries[e].rel_fill_rac == trk_idx_t'(e)))
          due_ok[e] = 1'b0;
      end
      merged_ok[e] = entries[e].state != TRK_MERGED ||
          (entries[e].merge_owner != trk_idx_t'(e) &&
           ((owner.state == TRK_MISS && owner.addr == entries[e].addr &&
             request[e] == u_holders.request_q[entries[e].merge_owner]) ||
            (owner.release_main && owner.rel_fill_wait && owner.rel_addr == entries[e].addr &&
             owner.rel_fill_rac == entries[e].merge_owner &&
             request[e] == record[entries[e].merge_owner])));
    end
  end

  // lookup copies, and the locks picked or being handed on by each release engine
  logic [NUM_BANKS-1:0] copy_ok;
  logic [NUM_BANKS-1:0] pick_ok;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_engine
    logic [2*NUM_TRK-1:0] pick;
    logic stage_b_main;
    logic stage_b_victim;
    trk_idx_t b_index;
    trk_entry_t named;

    assign copy_ok[b] = u_tracker.g_bank_io[b].u_lookup.valid_q == p1_valid_q[b] &&
        (!p1_valid_q[b] || u_tracker.g_bank_io[b].u_lookup.addr_q == p1_addr_q[b]);

    assign pick = u_tracker.g_release[b].u_release.pick_q;
    assign stage_b_main = u_tracker.g_release[b].u_release.b_valid_q &&
        u_tracker.g_release[b].u_release.b_main_q;
    assign stage_b_victim = u_tracker.g_release[b].u_release.b_valid_q &&
        u_tracker.g_release[b].u_release.b_victim_q;
    assign b_index = u_tracker.g_release[b].u_release.b_index_q;
    assign named = entries[b_index];

    always_comb begin
      pick_ok[b] = (pick & (pick - 1'b1)) == '0 && !(stage_b_main && stage_b_victim);
      for (int e = 0; e < NUM_TRK; e++) begin
        if (pick[e] && !(entries[e].release_main && !entries[e].rel_fill_wait &&
                         addr_bank(entries[e].rel_addr) == bank_t'(b)))
          pick_ok[b] = 1'b0;
        if (pick[NUM_TRK+e] && !(entries[e].release_victim && entries[e].bank == bank_t'(b)))
          pick_ok[b] = 1'b0;
      end
      if (stage_b_main && (pick[b_index] || !(named.release_main && !named.rel_fill_wait &&
                                             addr_bank(named.rel_addr) == bank_t'(b))))
        pick_ok[b] = 1'b0;
      if (stage_b_victim &&
          (pick[NUM_TRK+b_index] || !(named.release_victim && named.bank == bank_t'(b))))
        pick_ok[b] = 1'b0;
    end
  end

  // Immediate forms hold in the same cycle, so the induction needs one step fewer than
  // with the clocked property alone.
  always_comb begin
    if (checking) begin
      assert (clash == '0);
      assert (entry_ok == '1);
      assert (merged_ok == '1);
      assert (due_ok == '1);
      assert (lines_ok == '1);
      assert (copy_ok == '1);
      assert (pick_ok == '1);
    end
  end

  // two requests contending for one line, and readers sharing a fill
  logic [NUM_TRK-1:0] contended;
  logic [NUM_TRK-1:0] shared;

  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      contended[e] = 1'b0;
      shared[e] = 1'b0;
      for (int f = 0; f < NUM_TRK; f++) begin
        if (f != e && entries[e].state == TRK_WAIT_LINE && held(entries[f], entries[e].addr))
          contended[e] = 1'b1;
        if (f != e && entries[e].state == TRK_GRANTED && request[e].entry == trk_idx_t'(f) && held(
                entries[f], entries[e].addr
            ))
          shared[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (checking) begin
      cover (contended != '0 && $countones(shared) >= 2);
    end
  end

endmodule
