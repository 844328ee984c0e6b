module bd_bank_front
  import bd_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic clk,
    input logic rst_n,
    bd_init_if.user init,
    bd_req_if.dst new_req,
    bd_pass_if.dst fill,
    bd_pass_if.dst done,
    bd_pass_if.dst fwd,
    bd_pass_if.dst wb,
    bd_pass_if.dst replay,
    bd_lookup_if.bank lookup,
    bd_rsp_if.writer rsp,
    bd_bank_pipe_if.front pipe
);

  // sources, highest priority first
  localparam int SRC_POISON = 0;
  localparam int SRC_FILL = 1;
  localparam int SRC_DONE = 2;
  localparam int SRC_FWD = 3;
  localparam int SRC_WB = 4;
  localparam int SRC_REPLAY = 5;
  localparam int SRC_NEW = 6;
  localparam int NUM_SRC = 7;
  localparam int SRC_W = $clog2(NUM_SRC);
  localparam int NUM_PICK = 1 << SRC_W;
  localparam bank_t BANK_ID = bank_t'(BANK);

  typedef tag_t [NUM_WAYS-1:0] tag_set_t;
  typedef dir_entry_t [NUM_WAYS-1:0] dir_set_t;
  typedef logic [RSP_SLOT_W-1:0] slot_t;

  // P0
  logic p0_open;
  logic [NUM_SRC-1:0] src_valid;
  logic [NUM_SRC-1:0] src_blocked;
  core_t [NUM_SRC-1:0] src_core;
  pass_t [NUM_SRC-1:0] src_pass;
  logic [NUM_SRC-1:0] src_take;
  logic issue;
  logic [SRC_W-1:0] issue_src;
  pass_t [NUM_PICK-1:0] pass_pad;
  pass_t p0_pass;
  set_t p0_set;
  pass_t new_pass;

  // P1
  logic p1_valid_q;
  pass_t p1_pass_q;
  logic p1_rsv_q;
  slot_t p1_slot_q;
  logic p1_held;
  logic p1_dead_q;
  logic p1_new_q;
  logic p1_cancel;
  tag_set_t p1_tags_q;
  logic p1_tags_ram_q;
  dir_set_t p1_dir_q;
  logic p1_dir_ram_q;
  tag_set_t tag_rd;
  dir_set_t dir_rd;
  tag_set_t p1_tags;
  dir_set_t p1_dir;
  set_t p1_set;
  tag_t p1_tag;
  logic p1_hold;
  logic p1_advance;
  logic [NUM_WAYS-1:0] p1_match;
  logic p1_hit;
  way_t p1_hit_way;
  logic [NUM_WAYS-1:0] p1_busy;
  logic [NUM_WAYS-1:0] p1_invalid;
  logic [NUM_WAYS-1:0] p1_no_l1;
  logic p1_victim_found;
  way_t p1_victim_way;

  // response slots
  logic wb_slot_valid_q;
  slot_t wb_slot_q;
  logic wb_held;
  slot_t wb_slot;
  logic wb_first_q;
  logic ask_p1_q;
  logic ask_moved_q;
  logic ask_wb_q;
  logic ask_p0_q;
  logic grant_p1;
  logic grant_wb;
  logic p1_needs_slot;
  logic wb_needs_slot;
  logic p0_needs_slot;
  logic ask_p1;
  logic ask_wb;
  logic ask_p0;

  // fill order
  logic fill_aged_q;
  logic new_alone;

  // tag write register
  logic tw_valid_q;
  set_t tw_set_q;
  tag_set_t tw_tags_q;
  logic tw_force;
  logic tw_ram_wr;

  // P2 as seen from here
  set_t p2_set;
  logic dir_wr_en;
  set_t dir_wr_set;
  dir_set_t dir_wr_entries;
  logic poison_kill_p0;
  logic poison_kill_p1;

  // sources
  always_comb begin
    new_pass = '0;
    new_pass.kind = PASS_REQ;
    new_pass.addr = new_req.req.addr;
    new_pass.trk = {new_req.req.core, new_req.req.id};
    new_pass.op = new_req.req.op;
  end

  assign src_valid[SRC_POISON] = pipe.poison_valid;
  // A fill in its first cycle on offer goes after a new request: it yields
  // when the new request would win without it, and keeps its place above
  // every other source. From its second cycle on offer it ranks first again.
  assign new_alone = src_valid[SRC_NEW] && !src_valid[SRC_POISON] && !src_valid[SRC_DONE] &&
      !src_valid[SRC_FWD] && !src_valid[SRC_WB] && !src_valid[SRC_REPLAY];
  assign src_valid[SRC_FILL] = fill.valid && (fill_aged_q || !new_alone);
  assign src_valid[SRC_DONE] = done.valid && !src_blocked[SRC_DONE];
  assign src_valid[SRC_FWD] = fwd.valid;
  assign src_valid[SRC_WB] = wb.valid && wb_held;
  assign src_valid[SRC_REPLAY] = replay.valid && !src_blocked[SRC_REPLAY];
  // A poison update wins every pick but that of a request promoted by its
  // guaranteed share, so requests are held back while one waits. This keeps
  // the number of pending updates within the back's four slots.
  assign src_valid[SRC_NEW] = new_req.valid && !src_blocked[SRC_NEW] && !pipe.poison_valid;

  assign src_pass[SRC_POISON] = pipe.poison_pass;
  assign src_pass[SRC_FILL] = fill.pass;
  assign src_pass[SRC_DONE] = done.pass;
  assign src_pass[SRC_FWD] = fwd.pass;
  assign src_pass[SRC_WB] = wb.pass;
  assign src_pass[SRC_REPLAY] = replay.pass;
  assign src_pass[SRC_NEW] = new_pass;

  // passes that may answer a core wait while its response buffer is full
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) src_core[s] = src_pass[s].trk[TRK_W-1-:CORE_W];
    src_blocked = '0;
    src_blocked[SRC_DONE] = done.pass.kind == PASS_SNPDONE && rsp.rsp_full[src_core[SRC_DONE]];
    src_blocked[SRC_REPLAY] = rsp.rsp_full[src_core[SRC_REPLAY]];
    src_blocked[SRC_NEW] = rsp.rsp_full[src_core[SRC_NEW]];
  end

  // the fill on offer stays there until it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) fill_aged_q <= 1'b0;
    else fill_aged_q <= fill.valid && !fill.ready;
  end

  // P0 arbitration. Only a fill that reaches P2 while the tag write register
  // still holds an earlier fill's set closes P0, for the cycle in which the
  // older tags are written to the array.
  assign tw_force = pipe.tag_wr_slot && tw_valid_q;
  assign p0_open = rst_n && !init.sweep_valid && !tw_force && (!p1_valid_q || !p1_hold);

  bd_bank_arb #(
      .NUM_SRC  (NUM_SRC),
      .SHARE_SRC(SRC_NEW)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .open(p0_open),
      .src_valid(src_valid),
      .src_take(src_take),
      .issue(issue),
      .issue_src(issue_src)
  );

  assign pipe.poison_take = src_take[SRC_POISON];
  assign fill.ready = src_take[SRC_FILL];
  assign done.ready = src_take[SRC_DONE];
  assign fwd.ready = src_take[SRC_FWD];
  assign wb.ready = src_take[SRC_WB];
  assign replay.ready = src_take[SRC_REPLAY];
  assign new_req.ready = src_take[SRC_NEW];

  // padded to a power of two so the issue index stays inside
  assign pass_pad = ($bits(pass_pad))'(src_pass);
  assign p0_pass = pass_pad[issue_src];
  assign p0_set = addr_set(p0_pass.addr);

  // Slot asks, at most one a cycle. A grant comes back in the next cycle and
  // goes to the pass that asked, wherever it is by then. A write-back that
  // waited without asking goes first in the next cycle, so that passes in P1
  // cannot keep it out for good. A write-back of a full core does not ask,
  // because no slot of the core was free at the start of the cycle.
  assign grant_p1 = rsp.rsv_grant && (ask_p0_q || (ask_p1_q && !ask_moved_q));
  assign grant_wb = rsp.rsv_grant && ask_wb_q;
  assign wb_held = wb_slot_valid_q || grant_wb;
  assign wb_slot = wb_slot_valid_q ? wb_slot_q : rsp.rsv_slot;
  assign p1_held = p1_rsv_q || grant_p1;

  // a killed pass asks for no slot
  assign p1_needs_slot = p1_valid_q && (p1_pass_q.kind inside {PASS_REQ, PASS_SNPDONE}) &&
      !p1_held && !p1_dead_q && !p1_cancel;
  assign wb_needs_slot = wb.valid && !wb_held && !rsp.rsp_full[src_core[SRC_WB]];
  assign p0_needs_slot = issue && (p0_pass.kind inside {PASS_REQ, PASS_SNPDONE});

  always_comb begin
    ask_p1 = 1'b0;
    ask_wb = 1'b0;
    ask_p0 = 1'b0;
    if (wb_first_q && wb_needs_slot) ask_wb = 1'b1;
    else if (p1_needs_slot) ask_p1 = 1'b1;
    else if (wb_needs_slot) ask_wb = 1'b1;
    else if (p0_needs_slot) ask_p0 = 1'b1;
  end

  assign rsp.rsv_valid = ask_p1 || ask_wb || ask_p0;

  always_comb begin
    if (ask_p1) rsp.rsv_core = p1_pass_q.trk[TRK_W-1-:CORE_W];
    else if (ask_wb) rsp.rsv_core = src_core[SRC_WB];
    else rsp.rsv_core = p0_pass.trk[TRK_W-1-:CORE_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ask_p1_q <= 1'b0;
      ask_wb_q <= 1'b0;
      ask_p0_q <= 1'b0;
      ask_moved_q <= 1'b0;
      wb_first_q <= 1'b0;
    end else begin
      ask_p1_q <= ask_p1;
      ask_wb_q <= ask_wb;
      ask_p0_q <= ask_p0;
      ask_moved_q <= p1_advance;
      wb_first_q <= wb_needs_slot && !ask_wb;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_slot_valid_q <= 1'b0;
    end else if (src_take[SRC_WB]) begin
      wb_slot_valid_q <= 1'b0;
    end else if (grant_wb) begin
      wb_slot_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_wb) wb_slot_q <= rsp.rsv_slot;
  end

  // ingress keeps the write-back on offer while its slot may be held here
  assign wb.slot_held = ask_wb_q || wb_slot_valid_q;
  assign fill.slot_held = 1'b0;
  assign done.slot_held = 1'b0;
  assign fwd.slot_held = 1'b0;
  assign replay.slot_held = 1'b0;

  assign pipe.p2_grant = rsp.rsv_grant && ask_p1_q && ask_moved_q;
  assign pipe.p2_grant_slot = rsp.rsv_slot;

  // Tag write register. A fill loads its set's tags in its P2 cycle, and the
  // register goes to the array in the next cycle in which P0 issues nothing:
  // one with no pick, or the one that a fill reaching P2 closes while the
  // register is loaded. A reset drops it, as the sweep leaves every way invalid.
  assign tw_ram_wr = tw_valid_q && !issue;

  always_ff @(posedge clk) begin
    if (!rst_n) tw_valid_q <= 1'b0;
    else if (pipe.tag_wr_slot) tw_valid_q <= 1'b1;
    else if (tw_ram_wr) tw_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (pipe.tag_wr_slot) begin
      tw_set_q  <= pipe.tag_wr_set;
      tw_tags_q <= pipe.tag_wr_tags;
    end
  end

  // tag and directory arrays
  bd_tag_array u_tags (
      .clk(clk),
      .rd_en(issue),
      .rd_set(p0_set),
      .rd_tags(tag_rd),
      .wr_en(tw_ram_wr),
      .wr_set(tw_set_q),
      .wr_tags(tw_tags_q)
  );

  always_comb begin
    if (init.sweep_valid) begin
      dir_wr_en = 1'b1;
      dir_wr_set = init.sweep_set;
      dir_wr_entries = '0;
    end else begin
      dir_wr_en = pipe.dir_wr;
      dir_wr_set = p2_set;
      dir_wr_entries = pipe.dir_next;
    end
  end

  bd_dir_array u_dir (
      .clk(clk),
      .rd_en(issue),
      .rd_set(p0_set),
      .rd_entries(dir_rd),
      .wr_en(dir_wr_en),
      .wr_set(dir_wr_set),
      .wr_entries(dir_wr_entries)
  );

  // P1 views, with P2 writes and the tag write register bypassed in
  assign p2_set  = addr_set(pipe.p2_pass.addr);
  assign p1_tags = p1_tags_ram_q ? tag_rd : p1_tags_q;
  assign p1_dir  = p1_dir_ram_q ? dir_rd : p1_dir_q;
  assign p1_set  = addr_set(p1_pass_q.addr);
  assign p1_tag  = addr_tag(p1_pass_q.addr);

  // hazard hold
  always_comb begin
    p1_hold = 1'b0;
    if (pipe.p2_valid && p2_set == p1_set) p1_hold = 1'b1;
    if (pipe.p3_valid && pipe.p3_set == p1_set) p1_hold = 1'b1;
    if (pipe.p4_valid && pipe.p4_set == p1_set) p1_hold = 1'b1;
    p1_hold = p1_hold && p1_valid_q;
  end

  assign p1_advance = p1_valid_q && !p1_hold;

  // A write to a way drops a poison update for it that is issuing or in P1,
  // because the poison belongs to the data that was there before.
  assign poison_kill_p0 = pipe.poison_kill && issue && issue_src == SRC_W'(SRC_POISON);
  assign poison_kill_p1 = pipe.data_wr && p1_valid_q && p1_pass_q.kind == PASS_POISON &&
      p2_set == p1_set && pipe.data_way == p1_pass_q.way;

  // Ingress voids the new request taken in the cycle before with cancel. That
  // pass is in P1 then, held or not, and goes on dead: it makes no event,
  // writes nothing and gives back in P4 any slot it holds.
  always_ff @(posedge clk) begin
    if (!rst_n) p1_new_q <= 1'b0;
    else p1_new_q <= src_take[SRC_NEW];
  end

  assign p1_cancel = new_req.cancel && p1_new_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else if (issue) begin
      p1_valid_q <= 1'b1;
    end else if (p1_advance) begin
      p1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      p1_pass_q <= p0_pass;
      p1_rsv_q <= issue_src == SRC_W'(SRC_WB);
      p1_slot_q <= wb_slot;
      p1_dead_q <= poison_kill_p0;
      // the P2 fill is newer than the register, the register than the array
      p1_tags_ram_q <= !(pipe.tag_wr && p2_set == p0_set) && !(tw_valid_q && tw_set_q == p0_set);
      p1_tags_q <= (pipe.tag_wr && p2_set == p0_set) ? pipe.tags_next : tw_tags_q;
      p1_dir_ram_q <= !(pipe.dir_wr && p2_set == p0_set);
      p1_dir_q <= pipe.dir_next;
    end else if (p1_valid_q) begin
      if (grant_p1) begin
        p1_rsv_q  <= 1'b1;
        p1_slot_q <= rsp.rsv_slot;
      end
      p1_dead_q <= p1_dead_q || poison_kill_p1 || p1_cancel;
      p1_tags_ram_q <= 1'b0;
      p1_dir_ram_q <= 1'b0;
      if (pipe.tag_wr && p2_set == p1_set) p1_tags_q <= pipe.tags_next;
      else p1_tags_q <= p1_tags;
      if (pipe.dir_wr && p2_set == p1_set) p1_dir_q <= pipe.dir_next;
      else p1_dir_q <= p1_dir;
    end
  end

  // compare
  always_comb begin
    p1_hit_way = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      p1_match[w] = (p1_tags[w] == p1_tag) && (p1_dir[w].state != CL_I);
      // a way whose line another transaction holds is never a victim
      p1_busy[w] = p1_dir[w].busy || lookup.trk_locked_ways[w] || lookup.fwd_locked_ways[w];
      p1_invalid[w] = p1_dir[w].state == CL_I;
      p1_no_l1[w] = p1_dir[w].sharers == '0;
    end
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (p1_match[w]) p1_hit_way = way_t'(w);
    end
  end

  assign p1_hit = p1_match != '0;

  bd_bank_plru u_plru (
      .clk(clk),
      .rst_n(rst_n),
      .rd_set(p1_set),
      .busy(p1_busy),
      .invalid(p1_invalid),
      .no_l1(p1_no_l1),
      .victim_found(p1_victim_found),
      .victim_way(p1_victim_way),
      .touch_valid(pipe.lru_touch),
      .touch_set(p2_set),
      .touch_way(pipe.lru_way)
  );

  // line lock and write-back buffer lookup
  assign lookup.valid = p1_valid_q;
  assign lookup.addr = p1_pass_q.addr;
  assign lookup.p1_load = issue;
  assign lookup.p1_next_addr = p0_pass.addr;
  assign lookup.p1_next_valid = issue || (p1_valid_q && !p1_advance);

  // P2 register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe.p2_valid <= 1'b0;
    end else begin
      pipe.p2_valid <= p1_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_advance) begin
      pipe.p2_pass <= p1_pass_q;
      pipe.p2_rsv <= p1_held;
      pipe.p2_slot <= grant_p1 ? rsp.rsv_slot : p1_slot_q;
      pipe.p2_dead <= p1_dead_q || poison_kill_p1 || p1_cancel;
      pipe.p2_tags <= (pipe.tag_wr && p2_set == p1_set) ? pipe.tags_next : p1_tags;
      pipe.p2_dir <= p1_dir;
      pipe.p2_hit <= p1_hit;
      pipe.p2_hit_way <= p1_hit_way;
      pipe.p2_hit_entry <= p1_dir[p1_hit_way];
      pipe.p2_victim_found <= p1_victim_found;
      pipe.p2_victim_way <= p1_victim_way;
      pipe.p2_victim_entry <= p1_dir[p1_victim_way];
      pipe.p2_victim_addr <= make_addr(BANK_ID, p1_set, p1_tags[p1_victim_way]);
      pipe.p2_way_entry <= p1_dir[p1_pass_q.way];
      pipe.p2_way_tag_match <= p1_tags[p1_pass_q.way] == p1_tag;
      pipe.p2_way_addr <= make_addr(BANK_ID, p1_set, p1_tags[p1_pass_q.way]);
      pipe.p2_trk_hit <= lookup.trk_hit;
      pipe.p2_trk_owner <= lookup.trk_owner;
      pipe.p2_trk_remote <= lookup.trk_remote;
      pipe.p2_trk_mergeable <= lookup.trk_mergeable;
      pipe.p2_fwd_hit <= lookup.fwd_hit;
      pipe.p2_fwd_owner <= lookup.fwd_owner;
      pipe.p2_wbb_hit <= lookup.wbb_hit;
      pipe.p2_wbb_idx <= lookup.wbb_idx;
    end
  end

endmodule
