module tb;
  import bd_pkg::*;
  import bd_unit_pkg::*;
  import bank_ref_pkg::*;

  localparam bank_t BANK = 2'd0;
  localparam int POOL = 64;
  localparam int NUM_SRC = 6;
  localparam int SRC_NEW = 0;
  localparam int SRC_FILL = 1;
  localparam int SRC_DONE = 2;
  localparam int SRC_FWD = 3;
  localparam int SRC_WB = 4;
  localparam int SRC_REPLAY = 5;
  localparam int RANDOM_CYCLES = 30000;

  logic clk;
  logic rst_n;
  int   cycle;

  bd_init_if init_if ();
  bd_cfg_if cfg_if ();
  bd_req_if new_req_if ();
  bd_pass_if fill_if ();
  bd_pass_if done_if ();
  bd_pass_if fwd_if ();
  bd_pass_if wb_if ();
  bd_pass_if replay_if ();
  bd_lookup_if lookup_if ();
  bd_evt_if evt_if ();
  bd_rsp_if rsp_if ();
  bd_wbb_alloc_if wbb_if ();
  bd_fwd_data_if fwd_data_if ();
  bd_err_if err_if ();

  bd_bank #(
      .BANK(0)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init(init_if.user),
      .cfg(cfg_if.user),
      .new_req(new_req_if.dst),
      .fill(fill_if.dst),
      .done(done_if.dst),
      .fwd(fwd_if.dst),
      .wb(wb_if.dst),
      .replay(replay_if.dst),
      .lookup(lookup_if.bank),
      .evt(evt_if.bank),
      .rsp(rsp_if.writer),
      .wbb(wbb_if.bank),
      .fwd_data(fwd_data_if.bank),
      .err(err_if.src)
  );

  initial run_clock(clk);

  // ------------------------------------------------------------------
  // reference model and bookkeeping
  bank_ref model;

  typedef struct {
    pass_t pass;
    int cyc;
  } accepted_t;

  // what P4 of a decoded pass does with the core's response buffer
  typedef struct {
    bit write;
    bit may_cancel;
    bit must_cancel;
    core_t core;
    rsp_line_t line;
    bit data_known;
    int accept_cyc;
    int due;
  } exp_rsp_t;

  typedef struct {
    set_t set;
    dir_set_t dir;
    int cyc;
  } dir_write_t;

  typedef struct {
    bit gnt;
    wbb_idx_t idx;
  } wbb_claim_t;

  accepted_t accepted[$];
  exp_rsp_t exp_rsp[$];
  outcome_t exp_wbb[$];
  outcome_t exp_fwd[$];
  outcome_t exp_err[$];
  dir_write_t dir_writes[$];
  wbb_claim_t wbb_claims[$];
  bank_evt_t evt_log[$];
  rsp_line_t rsp_log[$];
  int rsp_cyc_log[$];
  int hold_cycles;
  int evt_count[16];
  int fwdr_count[8];
  int rsp_count;
  int cancel_count;
  int slot_retries;

  // Cancels by ingress: the plan for the next new-request takes (1 cancels),
  // then a random share of them. A killed request is offered again when
  // cancel_requeue is set, as ingress keeps it in its port register. A killed
  // pass makes no event and no response, and gives back in P4 the slot it may
  // hold: at the earliest four cycles after its take, and before the P4 of any
  // pass taken after it.
  typedef struct {
    core_t core;
    int cyc;
  } killed_t;

  bit cancel_plan[$];
  int cancel_pct;
  bit cancel_requeue;
  bit cancel_drive;
  killed_t killed_q[$];
  int kill_count;
  int kill_slot_count;
  int kill_held_count;

  // passes in the order P0 took them
  typedef struct {
    int src;
    pass_t pass;
    int cyc;
  } take_t;

  take_t take_log[$];

  // coverage of the tag write register, read from the design (not a check)
  int cov_tw_force;
  int cov_tw_drain;
  int cov_tw_load_held;
  int cov_tw_drain_held;
  int cov_tw_bypass;
  int cov_tw_fill_bypass;
  int cov_p2_bypass;
  int cov_tw_reset;

  // source queues
  pass_t src_q[NUM_SRC][$];
  bit reactions_on;

  // ------------------------------------------------------------------
  // lookup model: small table of addresses, copied to the visible side with
  // nonblocking assignments so the bank samples a settled table
  line_addr_t pool_addr[POOL];
  int pool_used;
  int lock_trk[POOL];
  bit lock_remote[POOL];
  bit lock_merge[POOL];
  int victim_lock[POOL];
  int fwd_lock[POOL];
  int wbb_entry[POOL];
  look_t look_vis[POOL];
  line_addr_t pool_vis[POOL];
  logic [NUM_WAYS-1:0] trk_ways[NUM_SETS];
  logic [NUM_WAYS-1:0] fwd_ways[NUM_SETS];
  logic [NUM_WAYS-1:0] trk_ways_vis[NUM_SETS];
  logic [NUM_WAYS-1:0] fwd_ways_vis[NUM_SETS];

  function automatic int pool_index(line_addr_t a);
    for (int i = 0; i < pool_used; i++) if (pool_addr[i] == a) return i;
    if (pool_used == POOL) $fatal(1, "address pool full");
    pool_addr[pool_used] = a;
    lock_trk[pool_used] = -1;
    lock_remote[pool_used] = 0;
    lock_merge[pool_used] = 0;
    victim_lock[pool_used] = -1;
    fwd_lock[pool_used] = -1;
    wbb_entry[pool_used] = -1;
    pool_used++;
    return pool_used - 1;
  endfunction

  function automatic look_t look_of(int i);
    look_t l;
    l = '0;
    if (lock_trk[i] >= 0) begin
      l.trk_hit = 1;
      l.trk_owner = trk_idx_t'(lock_trk[i]);
      l.trk_remote = lock_remote[i] && victim_lock[i] < 0;
      l.trk_mergeable = lock_merge[i];
    end else if (victim_lock[i] >= 0) begin
      l.trk_hit   = 1;
      l.trk_owner = trk_idx_t'(victim_lock[i]);
    end
    if (fwd_lock[i] >= 0) begin
      l.fwd_hit   = 1;
      l.fwd_owner = fwd_idx_t'(fwd_lock[i]);
    end
    if (wbb_entry[i] >= 0) begin
      l.wbb_hit = 1;
      l.wbb_idx = wbb_idx_t'(wbb_entry[i]);
    end
    return l;
  endfunction

  function automatic look_t look_addr(line_addr_t a);
    look_t l;
    l = '0;
    for (int i = 0; i < pool_used; i++) if (pool_addr[i] == a) l = look_of(i);
    l.trk_locked_ways = trk_ways[addr_set(a)];
    l.fwd_locked_ways = fwd_ways[addr_set(a)];
    return l;
  endfunction

  always_comb begin
    lookup_if.trk_hit = 1'b0;
    lookup_if.trk_owner = '0;
    lookup_if.trk_remote = 1'b0;
    lookup_if.trk_mergeable = 1'b0;
    lookup_if.fwd_hit = 1'b0;
    lookup_if.fwd_owner = '0;
    lookup_if.wbb_hit = 1'b0;
    lookup_if.wbb_idx = '0;
    lookup_if.trk_locked_ways = trk_ways_vis[addr_set(lookup_if.addr)];
    lookup_if.fwd_locked_ways = fwd_ways_vis[addr_set(lookup_if.addr)];
    for (int i = 0; i < POOL; i++) begin
      if (pool_vis[i] == lookup_if.addr) begin
        lookup_if.trk_hit = look_vis[i].trk_hit;
        lookup_if.trk_owner = look_vis[i].trk_owner;
        lookup_if.trk_remote = look_vis[i].trk_remote;
        lookup_if.trk_mergeable = look_vis[i].trk_mergeable;
        lookup_if.fwd_hit = look_vis[i].fwd_hit;
        lookup_if.fwd_owner = look_vis[i].fwd_owner;
        lookup_if.wbb_hit = look_vis[i].wbb_hit;
        lookup_if.wbb_idx = look_vis[i].wbb_idx;
      end
    end
  end

  // ------------------------------------------------------------------
  // response buffer model: four slots a core, 0 free, 1 reserved, 2 full.
  // An ask is answered in the next cycle from the slots free at the start of
  // the cycle, and a blocked core counts as full.
  int slot_state[NUM_CORES][RSP_LINES];
  int slot_drain[NUM_CORES][RSP_LINES];
  logic [NUM_CORES-1:0] core_block;
  // last cycle in which a core had no slot to give, and in which a
  // write-back waited at P0
  int short_cyc[NUM_CORES];
  logic [NUM_CORES-1:0] full_vis;
  int wb_wait_cyc;

  // write-back buffer model
  int wbb_state[NUM_WBB];
  bit wbb_full;
  logic [NUM_WBB-1:0] wbb_free_vis;
  logic wbb_full_vis;

  always_comb begin
    wbb_if.gnt = 1'b0;
    wbb_if.idx = '0;
    for (int k = NUM_WBB - 1; k >= 0; k--) begin
      if (wbb_free_vis[k]) begin
        wbb_if.gnt = wbb_if.req && !wbb_full_vis;
        wbb_if.idx = wbb_idx_t'(k);
      end
    end
  end

  // ------------------------------------------------------------------
  // checks
  function automatic string kind_name(evt_kind_e k);
    return k.name();
  endfunction

  task automatic compare_evt(bank_evt_t got, outcome_t o, pass_t p);
    bank_evt_t e;
    bit bad;
    e   = o.evt;
    bad = got.kind != e.kind;
    case (e.kind)
      EVT_GRANT: bad |= got.trk != e.trk;
      EVT_WAIT:
      bad |= got.trk != e.trk || got.owner != e.owner || got.owner_is_fwd != e.owner_is_fwd ||
          (e.owner == e.trk && !e.owner_is_fwd && got.wbb != e.wbb);
      EVT_MERGE: bad |= got.trk != e.trk || got.owner != e.owner;
      EVT_SNOOP: bad |= got.trk != e.trk || got.snp_op != e.snp_op || got.cores != e.cores;
      EVT_MISS:
      bad |= got.trk != e.trk || got.msg_type != e.msg_type || got.way != e.way ||
          got.rac != e.rac || got.victim_valid != e.victim_valid ||
          (e.victim_valid && (got.victim_addr != e.victim_addr ||
                              got.victim_dirty != e.victim_dirty ||
                              got.victim_sharers != e.victim_sharers));
      EVT_EVICT_DONE:
      bad |= got.trk != e.trk || got.rac != e.rac || got.dirty != e.dirty ||
          (e.dirty && got.wbb != e.wbb);
      EVT_FILL_DONE: bad |= got.trk != e.trk || got.rac != e.rac;
      EVT_WB_DONE: bad |= got.addr != e.addr || got.cores != e.cores;
      EVT_RETRY: bad |= got.trk != e.trk || got.msg_type != e.msg_type;
      EVT_FWD_RESULT: begin
        bad |= got.fwd != e.fwd || got.fwd_result != e.fwd_result;
        case (e.fwd_result)
          FWDR_WAIT: bad |= got.owner != e.owner || got.owner_is_fwd != e.owner_is_fwd;
          FWDR_RECALL: bad |= got.cores != e.cores || got.snp_op != e.snp_op;
          FWDR_WBB: bad |= got.wbb != e.wbb;
          FWDR_DATA: bad |= o.fwd_send && got.dirty != e.dirty;
          default: ;
        endcase
      end
      default: bad = 1;
    endcase
    if (bad)
      fail($sformatf(
           "event for %s trk %0d addr %h: got %s %p, expected %s %p",
           p.kind.name(),
           p.trk,
           p.addr,
           got.kind.name(),
           got,
           e.kind.name(),
           e
           ));
  endtask

  task automatic compare_dir(dir_write_t w, set_t s, dir_set_t d, string what);
    if (w.set != s || w.dir != d) begin
      fail($sformatf(
           "directory write %s: set %0d got %p expected set %0d %p", what, w.set, w.dir, s, d));
    end
  endtask

  // ------------------------------------------------------------------
  // mini tracker for the random phase
  typedef struct {
    int due;
    int what;
    pass_t pass;
    int index;
  } action_t;

  localparam int ACT_SEND_FILL = 0;
  localparam int ACT_SEND_DONE = 1;
  localparam int ACT_SEND_FWD = 2;
  localparam int ACT_SEND_REPLAY = 3;
  localparam int ACT_RELEASE = 4;
  localparam int ACT_WBB_RETIRE = 5;
  localparam int ACT_SEND_NEW = 6;

  action_t actions[$];
  bit trk_busy[NUM_TRK];
  bit fwd_busy[NUM_FWD];
  bit wb_busy[NUM_CORES];
  pass_t trk_pass[NUM_TRK];
  int trk_lock_index[NUM_TRK];

  function automatic bit set_in_flight(set_t s);
    foreach (accepted[i]) if (addr_set(accepted[i].pass.addr) == s) return 1;
    return 0;
  endfunction

  function automatic line_t random_line();
    line_t d;
    for (int i = 0; i < LINE_W / 32; i++) d[i*32+:32] = $urandom();
    return d;
  endfunction

  function automatic void schedule(int delay, int what, pass_t p, int index);
    action_t a;
    a.due   = cycle + delay;
    a.what  = what;
    a.pass  = p;
    a.index = index;
    actions.push_back(a);
  endfunction

  function automatic void send_fill(pass_t req, way_t way, msg_type_e msg);
    pass_t f;
    int hw;
    f = '0;
    f.kind = PASS_FILL;
    f.addr = req.addr;
    f.trk = req.trk;
    f.rac = rac_idx_t'(req.trk);
    f.way = way;
    f.cores = core_vec_t'(1) << req.trk[TRK_W-1-:CORE_W];
    f.has_data = 1;
    f.data = random_line();
    f.grant = GRANT_M;
    if (msg == MSG_GETS) f.grant = ($urandom_range(1) != 0) ? GRANT_E : GRANT_S;
    hw = model.find(req.addr);
    if (msg == MSG_UPG && hw == int'(way) && $urandom_range(1) != 0) f.has_data = 0;
    schedule($urandom_range(30, 4), ACT_SEND_FILL, f, 0);
  endfunction

  function automatic void react(bank_evt_t e, pass_t p);
    int i;
    int v;
    pass_t n;
    set_t s;
    int hw;
    s = addr_set(p.addr);
    i = pool_index(p.addr);
    case (e.kind)
      EVT_GRANT: begin
        lock_trk[i] = p.trk;
        lock_remote[i] = 0;
        schedule($urandom_range(20, 2), ACT_RELEASE, p, i);
      end
      EVT_WAIT: begin
        n = p;
        n.kind = PASS_REQ;
        n.replay = 1;
        n.has_data = 0;
        schedule($urandom_range(20, 3), ACT_SEND_REPLAY, n, 0);
      end
      EVT_MERGE: trk_busy[p.trk] = 0;
      EVT_SNOOP: begin
        lock_trk[i] = p.trk;
        lock_remote[i] = 0;
        n = p;
        n.kind = PASS_SNPDONE;
        n.cores = e.cores;
        hw = model.find(p.addr);
        n.has_data = 0;
        if (hw >= 0 && model.dir[s][hw].l1_excl && model.dir[s][hw].sharers == e.cores &&
            $urandom_range(
                1
            ) != 0) begin
          n.has_data = 1;
          n.data = random_line();
        end
        schedule($urandom_range(25, 3), ACT_SEND_DONE, n, 0);
      end
      EVT_MISS: begin
        lock_trk[i] = p.trk;
        lock_remote[i] = 1;
        trk_pass[p.trk] = p;
        if (e.victim_valid) begin
          v = pool_index(e.victim_addr);
          victim_lock[v] = p.trk;
          n = '0;
          n.kind = PASS_EVICT;
          n.addr = e.victim_addr;
          n.trk = p.trk;
          n.rac = rac_idx_t'(p.trk);
          n.way = e.way;
          if (model.dir[s][e.way].l1_excl && $urandom_range(1) != 0) begin
            n.has_data = 1;
            n.dirty = 1;
            n.data = random_line();
          end
          schedule($urandom_range(30, 3), ACT_SEND_DONE, n, 0);
        end else begin
          send_fill(p, e.way, e.msg_type);
        end
        trk_pass[p.trk].way = e.way;
        trk_pass[p.trk].fwd_type = e.msg_type;
      end
      EVT_EVICT_DONE: begin
        v = pool_index(p.addr);
        victim_lock[v] = -1;
        if (e.dirty) schedule($urandom_range(60, 10), ACT_WBB_RETIRE, p, v);
        send_fill(trk_pass[p.trk], trk_pass[p.trk].way, trk_pass[p.trk].fwd_type);
      end
      EVT_FILL_DONE: begin
        lock_remote[i] = 0;
        schedule($urandom_range(20, 2), ACT_RELEASE, p, i);
      end
      EVT_RETRY: begin
        n = p;
        if (p.kind == PASS_REQ) n.replay = 1;
        schedule(8, (p.kind == PASS_REQ) ? ACT_SEND_REPLAY : ACT_SEND_DONE, n, 0);
      end
      EVT_WB_DONE: wb_busy[p.trk[TRK_W-1-:CORE_W]] = 0;
      EVT_FWD_RESULT: begin
        case (e.fwd_result)
          FWDR_WAIT: begin
            n = p;
            n.kind = PASS_FWD;
            schedule($urandom_range(20, 3), ACT_SEND_FWD, n, 0);
          end
          FWDR_RECALL: begin
            fwd_lock[i] = p.fwd;
            n = p;
            n.kind = PASS_FWDDONE;
            n.cores = e.cores;
            hw = model.find(p.addr);
            n.has_data = 0;
            if (hw >= 0 && model.dir[s][hw].l1_excl && $urandom_range(1) != 0) begin
              n.has_data = 1;
              n.data = random_line();
            end
            schedule($urandom_range(25, 3), ACT_SEND_FWD, n, 0);
          end
          default: begin
            if (fwd_lock[i] == int'(p.fwd)) fwd_lock[i] = -1;
            fwd_busy[p.fwd] = 0;
          end
        endcase
      end
      default: ;
    endcase
  endfunction

  // spontaneous changes wait until no pass for the set is in flight
  function automatic bit run_action(action_t a);
    case (a.what)
      ACT_SEND_FILL: src_q[SRC_FILL].push_back(a.pass);
      ACT_SEND_DONE: src_q[SRC_DONE].push_back(a.pass);
      ACT_SEND_FWD: src_q[SRC_FWD].push_back(a.pass);
      ACT_SEND_REPLAY: src_q[SRC_REPLAY].push_back(a.pass);
      ACT_SEND_NEW: src_q[SRC_NEW].push_back(a.pass);
      ACT_RELEASE: begin
        if (set_in_flight(addr_set(pool_addr[a.index]))) return 0;
        if (lock_trk[a.index] == int'(a.pass.trk)) lock_trk[a.index] = -1;
        trk_busy[a.pass.trk] = 0;
      end
      ACT_WBB_RETIRE: begin
        if (set_in_flight(addr_set(pool_addr[a.index]))) return 0;
        wbb_state[wbb_entry[a.index]] = 0;
        wbb_entry[a.index] = -1;
      end
      default: ;
    endcase
    return 1;
  endfunction

  // ------------------------------------------------------------------
  // one process samples the cycle and drives the sources
  pass_t drive_pass[NUM_SRC];
  bit drive_valid[NUM_SRC];

  always @(posedge clk) begin
    int taken;
    pass_t p;
    outcome_t o;
    bank_evt_t got;
    look_t lk;
    wbb_claim_t claim;
    dir_write_t w;
    exp_rsp_t er;
    set_t ps;
    dir_set_t pd;
    action_t keep[$];
    int retire_before;

    cycle <= cycle + 1;
    cancel_drive  = 0;
    retire_before = -1;
    if (!rst_n && dut.u_front.tw_valid_q) cov_tw_reset++;

    if (rst_n) begin
      // passes taken this cycle
      taken = -1;
      if (new_req_if.valid && new_req_if.ready) taken = SRC_NEW;
      if (fill_if.valid && fill_if.ready) taken = SRC_FILL;
      if (done_if.valid && done_if.ready) taken = SRC_DONE;
      if (fwd_if.valid && fwd_if.ready) taken = SRC_FWD;
      if (wb_if.valid && wb_if.ready) taken = SRC_WB;
      if (replay_if.valid && replay_if.ready) taken = SRC_REPLAY;
      if (taken >= 0) begin
        accepted_t a;
        a.pass = src_q[taken].pop_front();
        a.cyc  = cycle;
        if (a.pass.kind inside {PASS_REQ, PASS_SNPDONE} && full_vis[a.pass.trk[TRK_W-1-:CORE_W]])
          fail("pass issued for a core with no free response line");
        accepted.push_back(a);
        take_log.push_back('{taken, a.pass, cycle});
        if (taken == SRC_NEW) begin
          if (cancel_plan.size() > 0) cancel_drive = cancel_plan.pop_front();
          else cancel_drive = cancel_pct > 0 && $urandom_range(99) < cancel_pct;
        end
        if (cancel_drive) begin
          killed_t k;
          void'(accepted.pop_back());
          k.core = a.pass.trk[TRK_W-1-:CORE_W];
          k.cyc  = cycle;
          killed_q.push_back(k);
          kill_count++;
          if (cancel_requeue) schedule($urandom_range(6, 1), ACT_SEND_NEW, a.pass, 0);
        end
      end
      if (new_req_if.cancel && dut.u_front.p1_hold) kill_held_count++;

      // coverage of the tag write register
      if (dut.u_front.tw_force) cov_tw_force++;
      if (dut.u_front.tw_ram_wr && !dut.u_front.tw_force) cov_tw_drain++;
      if (dut.u_front.p1_hold && dut.pipe.tag_wr_slot) cov_tw_load_held++;
      if (dut.u_front.p1_hold && dut.u_front.tw_ram_wr) cov_tw_drain_held++;
      if (dut.u_front.issue && dut.u_front.tw_valid_q &&
          dut.u_front.tw_set_q == dut.u_front.p0_set) begin
        cov_tw_bypass++;
        if (dut.u_front.p0_pass.kind == PASS_FILL) cov_tw_fill_bypass++;
      end
      if (dut.u_front.issue && dut.pipe.tag_wr && dut.u_front.p2_set == dut.u_front.p0_set)
        cov_p2_bypass++;
      if (wb_if.valid && !wb_if.ready) wb_wait_cyc = cycle;
      if (p0_blocked()) hold_cycles++;

      // slot asks, answered in the next cycle
      begin
        bit granted;
        int k_free;
        granted = 0;
        k_free  = -1;
        if (rsp_if.rsv_valid && !core_block[rsp_if.rsv_core]) begin
          for (int k = RSP_LINES - 1; k >= 0; k--)
          if (slot_state[rsp_if.rsv_core][k] == 0) k_free = k;
        end
        if (k_free >= 0) begin
          granted = 1;
          slot_state[rsp_if.rsv_core][k_free] = 1;
        end else if (rsp_if.rsv_valid) begin
          short_cyc[rsp_if.rsv_core] = cycle;
        end
        rsp_if.rsv_grant <= granted;
        rsp_if.rsv_slot  <= RSP_SLOT_W'(k_free < 0 ? 0 : k_free);
      end
      for (int c = 0; c < NUM_CORES; c++) if (full_vis[c]) short_cyc[c] = cycle;

      // write-back buffer claims
      if (wbb_if.req) begin
        claim.gnt = wbb_if.gnt;
        claim.idx = wbb_if.idx;
        wbb_claims.push_back(claim);
        if (wbb_if.gnt) wbb_state[wbb_if.idx] = 1;
      end

      // events: the model decodes the pass now, in pipeline order
      if (evt_if.valid) begin
        accepted_t a;
        got = evt_if.evt;
        evt_count[got.kind]++;
        if (got.kind == EVT_FWD_RESULT) fwdr_count[got.fwd_result]++;
        if (accepted.size() == 0) begin
          fail("event with no pass");
        end else begin
          a = accepted.pop_front();
          p = a.pass;
          retire_before = a.cyc;
          lk = look_addr(p.addr);
          claim = '{0, '0};
          if (p.kind == PASS_EVICT && wbb_claims.size() > 0) claim = wbb_claims[0];
          if (got.kind == EVT_RETRY && p.kind inside {PASS_REQ, PASS_SNPDONE}) begin
            bank_ref saved;
            saved = new model;
            model.decode(p, lk, claim.gnt, claim.idx, o);
            if (o.evt.kind != EVT_RETRY && o.rsp_write) begin
              // the pass found no slot by P2, which is allowed only after its
              // core ran short or a write-back took the bank's ask
              if (short_cyc[p.trk[TRK_W-1-:CORE_W]] < a.cyc && wb_wait_cyc < a.cyc)
                fail($sformatf("retry for want of a slot, core %0d never short",
                               p.trk[TRK_W-1-:CORE_W]));
              model = saved;
              o = slot_retry(p);
              slot_retries++;
            end
          end else begin
            model.decode(p, lk, claim.gnt, claim.idx, o);
          end
          if (o.wbb_req) begin
            if (wbb_claims.size() == 0) fail("no write-back buffer claim");
            else void'(wbb_claims.pop_front());
          end
          compare_evt(got, o, p);
          if (o.dir_write) begin
            if (dir_writes.size() == 0 || dir_writes[0].cyc != cycle - 1) begin
              fail($sformatf("missing directory write for %s", p.kind.name()));
            end else begin
              w = dir_writes.pop_front();
              compare_dir(w, o.set, o.dir, p.kind.name());
            end
          end
          er.write = o.rsp_write;
          er.may_cancel = !o.rsp_write && p.kind inside {PASS_REQ, PASS_SNPDONE, PASS_WB};
          er.must_cancel = !o.rsp_write && p.kind == PASS_WB;
          er.core = p.trk[TRK_W-1-:CORE_W];
          er.line = o.rsp;
          er.data_known = o.rsp_data_known;
          er.accept_cyc = a.cyc;
          er.due = cycle + 1;
          exp_rsp.push_back(er);
          if (o.wbb_write) exp_wbb.push_back(o);
          if (o.fwd_send) exp_fwd.push_back(o);
          if (o.err) exp_err.push_back(o);
          evt_log.push_back(got);
          if (reactions_on) react(got, p);
        end
      end

      // a directory write with no event is the poison update
      if (dir_writes.size() > 0 && dir_writes[0].cyc == cycle - 1) begin
        w = dir_writes.pop_front();
        if (!model.apply_poison(w.set, w.dir, pd)) fail("directory write with no pass");
        else compare_dir(w, w.set, pd, "poison");
      end

      if (dut.u_front.dir_wr_en && !init_if.sweep_valid) begin
        w.set = dut.u_front.dir_wr_set;
        w.dir = dut.u_front.dir_wr_entries;
        w.cyc = cycle;
        dir_writes.push_back(w);
      end

      // P4 outputs against expectations, one cycle after the event
      if (exp_rsp.size() != 0 && exp_rsp[0].due == cycle) begin
        er = exp_rsp.pop_front();
        if (rsp_if.wr_valid != er.write) fail($sformatf("response write %b, expected %p", rsp_if.wr_valid, er));
        if (rsp_if.cancel_valid && !er.may_cancel) fail("slot given back by a pass that needs none");
        if (!rsp_if.cancel_valid && er.must_cancel) fail("write-back kept its slot");
        if (rsp_if.wr_valid || rsp_if.cancel_valid) begin
          if (rsp_if.wr_valid) begin
            rsp_count++;
            if (rsp_if.wr_core != er.core || slot_state[er.core][rsp_if.wr_slot] != 1)
              fail("response core or slot not reserved");
            if (rsp_if.wr_line.op != er.line.op || rsp_if.wr_line.id != er.line.id ||
                rsp_if.wr_line.addr != er.line.addr)
              fail($sformatf("response header got %p expected %p", rsp_if.wr_line, er.line));
            if (er.line.op inside {RSP_DATAS, RSP_DATAE, RSP_DATAM}) begin
              if (rsp_if.wr_line.poison != er.line.poison)
                fail($sformatf(
                     "response poison %b expected %b", rsp_if.wr_line.poison, er.line.poison));
              if (er.data_known && rsp_if.wr_line.data != er.line.data) fail("response data");
            end
            rsp_log.push_back(rsp_if.wr_line);
            rsp_cyc_log.push_back(cycle - er.accept_cyc);
            slot_state[er.core][rsp_if.wr_slot] = 2;
            slot_drain[er.core][rsp_if.wr_slot] = cycle + $urandom_range(6, 2);
          end else begin
            cancel_count++;
            if (rsp_if.cancel_core != er.core || slot_state[er.core][rsp_if.cancel_slot] != 1)
              fail("cancel core or slot not reserved");
            slot_state[er.core][rsp_if.cancel_slot] = 0;
          end
        end
      end else if (rsp_if.cancel_valid && !rsp_if.wr_valid &&
                   killed_give_back(rsp_if.cancel_core, rsp_if.cancel_slot)) begin
        kill_slot_count++;
      end else if (rsp_if.wr_valid || rsp_if.cancel_valid) begin
        fail("response line or cancel with no pass in P4");
      end

      // killed passes taken before a pass now in P3 are past P4
      while (killed_q.size() > 0 && killed_q[0].cyc < retire_before) void'(killed_q.pop_front());

      if (wbb_if.wr_valid) begin
        if (exp_wbb.size() == 0) begin
          fail("write-back buffer write not expected");
        end else begin
          o = exp_wbb.pop_front();
          // the buffer knows the line from its write on, so lookups hit from the next cycle
          if (reactions_on) wbb_entry[pool_index(wbb_if.wr_addr)] = wbb_if.wr_idx;
          if (wbb_if.wr_idx != o.wbb_idx || wbb_if.wr_addr != o.wbb_addr ||
              wbb_if.wr_poison != o.wbb_poison || (o.wbb_data_known && wbb_if.wr_data != o.wbb_data))
            fail("write-back buffer line");
        end
      end

      if (fwd_data_if.valid) begin
        if (exp_fwd.size() == 0) begin
          fail("forward data not expected");
        end else begin
          o = exp_fwd.pop_front();
          if (fwd_data_if.fwd != o.fwd || fwd_data_if.dirty != o.fwd_dirty ||
              fwd_data_if.poison != o.fwd_poison ||
              (o.fwd_data_known && fwd_data_if.data != o.fwd_data))
            fail("forward data line");
        end
      end

      if (err_if.valid) begin
        if (exp_err.size() == 0) begin
          fail($sformatf("error report not expected: %p", err_if.rec));
        end else begin
          o = exp_err.pop_front();
          if (err_if.rec.syndrome != o.syn || err_if.rec.addr != o.err_addr)
            fail($sformatf(
                 "error report got %p expected %s %h", err_if.rec, o.syn.name(), o.err_addr));
        end
      end

      // response slots drain
      for (int c = 0; c < NUM_CORES; c++)
      for (int k = 0; k < RSP_LINES; k++)
      if (slot_state[c][k] == 2 && slot_drain[c][k] <= cycle) slot_state[c][k] = 0;

      // scheduled actions
      keep = {};
      foreach (actions[i]) begin
        if (actions[i].due > cycle || !run_action(actions[i])) keep.push_back(actions[i]);
      end
      actions = keep;
    end

    // drive the sources; a pass stays on its port until taken
    for (int k = 0; k < NUM_SRC; k++) begin
      drive_valid[k] = src_q[k].size() > 0 && rst_n;
      drive_pass[k]  = drive_valid[k] ? src_q[k][0] : '0;
    end
    new_req_if.valid <= drive_valid[SRC_NEW];
    new_req_if.cancel <= cancel_drive;
    new_req_if.req.core <= drive_pass[SRC_NEW].trk[TRK_W-1-:CORE_W];
    new_req_if.req.id <= drive_pass[SRC_NEW].trk[TXN_ID_W-1:0];
    new_req_if.req.op <= drive_pass[SRC_NEW].op;
    new_req_if.req.addr <= drive_pass[SRC_NEW].addr;
    fill_if.valid <= drive_valid[SRC_FILL];
    fill_if.pass <= drive_pass[SRC_FILL];
    done_if.valid <= drive_valid[SRC_DONE];
    done_if.pass <= drive_pass[SRC_DONE];
    fwd_if.valid <= drive_valid[SRC_FWD];
    fwd_if.pass <= drive_pass[SRC_FWD];
    wb_if.valid <= drive_valid[SRC_WB];
    wb_if.pass <= drive_pass[SRC_WB];
    replay_if.valid <= drive_valid[SRC_REPLAY];
    replay_if.pass <= drive_pass[SRC_REPLAY];

    // visible copies of the neighbour models
    for (int i = 0; i < POOL; i++) begin
      pool_vis[i] <= (i < pool_used) ? pool_addr[i] : '1;
      look_vis[i] <= (i < pool_used) ? look_of(i) : '0;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      bit any_free;
      any_free = 0;
      for (int k = 0; k < RSP_LINES; k++) any_free |= slot_state[c][k] == 0;
      rsp_if.rsp_full[c] <= !any_free || core_block[c] || !rst_n;
      full_vis[c] <= !any_free || core_block[c] || !rst_n;
    end
    for (int k = 0; k < NUM_SETS; k++) begin
      trk_ways_vis[k] <= trk_ways[k];
      fwd_ways_vis[k] <= fwd_ways[k];
    end
    for (int k = 0; k < NUM_WBB; k++) wbb_free_vis[k] <= wbb_state[k] == 0;
    wbb_full_vis <= wbb_full;
  end

  // a slot given back in P4 by a killed pass of the core, which frees it
  function automatic bit killed_give_back(core_t c, logic [RSP_SLOT_W-1:0] slot);
    for (int i = 0; i < killed_q.size(); i++) begin
      if (killed_q[i].cyc > cycle - 4) return 0;
      if (killed_q[i].core == c) begin
        if (slot_state[c][slot] != 1) fail("a killed pass gave back a slot that was not reserved");
        slot_state[c][slot] = 0;
        for (int j = 0; j <= i; j++) void'(killed_q.pop_front());
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic outcome_t slot_retry(pass_t p);
    outcome_t r;
    r.evt = '0;
    r.evt.kind = EVT_RETRY;
    r.evt.trk = p.trk;
    r.evt.msg_type = msg_type_e'({1'b0, p.kind});
    r.evt_valid = 1;
    return r;
  endfunction

  function automatic bit p0_blocked();
    return dut.u_front.p1_hold;
  endfunction

  // ------------------------------------------------------------------
  // directed steps
  function automatic line_addr_t line(int set, int tag);
    return make_addr(BANK, set_t'(set), tag_t'(tag));
  endfunction

  function automatic trk_idx_t trk_of(int core, int id);
    return trk_idx_t'(core * 8 + id);
  endfunction

  task automatic idle(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 12) begin
      @(posedge clk);
      if (accepted.size() == 0 && exp_rsp.size() == 0 && exp_wbb.size() == 0 &&
          exp_fwd.size() == 0 && exp_err.size() == 0 &&
          src_q[0].size() + src_q[1].size() + src_q[2].size() + src_q[3].size() +
          src_q[4].size() + src_q[5].size() == 0)
        quiet++;
      else quiet = 0;
    end
    killed_q.delete();
  endtask

  task automatic expect_evt(evt_kind_e kind, output bank_evt_t e);
    int wait_cycles;
    wait_cycles = 0;
    while (evt_log.size() == 0) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 200) begin
        fail($sformatf("no event, expected %s", kind.name()));
        e = '0;
        return;
      end
    end
    e = evt_log.pop_front();
    if (e.kind != kind) fail($sformatf("event %s, expected %s", e.kind.name(), kind.name()));
  endtask

  task automatic request(int core, int id, core_req_op_e op, line_addr_t a);
    pass_t p;
    p = '0;
    p.kind = PASS_REQ;
    p.trk = trk_of(core, id);
    p.op = op;
    p.addr = a;
    src_q[SRC_NEW].push_back(p);
  endtask

  task automatic req_evt(int core, int id, core_req_op_e op, line_addr_t a, evt_kind_e kind,
                         output bank_evt_t e);
    request(core, id, op, a);
    expect_evt(kind, e);
  endtask

  task automatic fill_line(int core, int id, line_addr_t a, way_t way, grant_e grant,
                           core_vec_t cores);
    bank_evt_t e;
    src_q[SRC_FILL].push_back(fill_pass(core, id, a, way, grant, cores));
    expect_evt(EVT_FILL_DONE, e);
  endtask

  // bring a line in: miss, fill, and return its way
  task automatic install(int core, int id, core_req_op_e op, line_addr_t a, grant_e grant,
                         output way_t way);
    bank_evt_t e;
    req_evt(core, id, op, a, EVT_MISS, e);
    way = e.way;
    fill_line(core, id, a, e.way, grant, core_vec_t'(1) << core);
  endtask

  task automatic snpdone(int core, int id, core_req_op_e op, line_addr_t a, core_vec_t cores,
                         bit with_data);
    pass_t p;
    p = '0;
    p.kind = PASS_SNPDONE;
    p.trk = trk_of(core, id);
    p.op = op;
    p.addr = a;
    p.cores = cores;
    p.has_data = with_data;
    p.dirty = with_data;
    p.data = random_line();
    src_q[SRC_DONE].push_back(p);
  endtask

  task automatic writeback(int core, line_addr_t a, bit poison);
    pass_t p;
    p = '0;
    p.kind = PASS_WB;
    p.trk = trk_of(core, 0);
    p.cores = core_vec_t'(1) << core;
    p.addr = a;
    p.has_data = 1;
    p.dirty = 1;
    p.poison = poison;
    p.data = random_line();
    src_q[SRC_WB].push_back(p);
  endtask

  task automatic forward(int fwd, msg_type_e t, line_addr_t a, bit done, core_vec_t cores,
                         bit with_data);
    pass_t p;
    p = '0;
    p.kind = done ? PASS_FWDDONE : PASS_FWD;
    p.fwd = fwd_idx_t'(fwd);
    p.fwd_type = t;
    p.addr = a;
    p.cores = cores;
    p.has_data = with_data;
    p.dirty = with_data;
    p.data = random_line();
    src_q[SRC_FWD].push_back(p);
  endtask

  task automatic fwd_evt(int fwd, msg_type_e t, line_addr_t a, fwd_result_e r, output bank_evt_t e);
    forward(fwd, t, a, 0, '0, 0);
    expect_evt(EVT_FWD_RESULT, e);
    if (e.fwd_result != r)
      fail($sformatf("forward %s result %s expected %s", t.name(), e.fwd_result.name(), r.name()));
  endtask

  task automatic check_rsp(rsp_line_t got, core_rsp_op_e op);
    if (got.op != op) fail($sformatf("response %s expected %s", got.op.name(), op.name()));
  endtask

  task automatic last_rsp(core_rsp_op_e op);
    rsp_line_t r;
    int wait_cycles;
    wait_cycles = 0;
    while (rsp_log.size() == 0 && wait_cycles < 20) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (rsp_log.size() == 0) begin
      fail($sformatf("no response, expected %s", op.name()));
      return;
    end
    r = rsp_log.pop_front();
    void'(rsp_cyc_log.pop_front());
    check_rsp(r, op);
  endtask

  function automatic void set_lock(line_addr_t a, int trk, bit remote);
    int i;
    i = pool_index(a);
    lock_trk[i] = trk;
    lock_remote[i] = remote;
  endfunction

  task automatic do_reset();
    rst_n <= 1'b0;
    init_if.sweep_valid <= 1'b0;
    init_if.sweep_set <= '0;
    idle(3);
    rst_n <= 1'b1;
    for (int s = 0; s < NUM_SETS; s++) begin
      init_if.sweep_valid <= 1'b1;
      init_if.sweep_set   <= set_t'(s);
      @(posedge clk);
    end
    init_if.sweep_valid <= 1'b0;
    model.clear();
    idle(2);
  endtask

  // ------------------------------------------------------------------
  task automatic test_hits();
    bank_evt_t e;
    way_t way;
    line_addr_t a;
    int lat;
    a = line(3, 'h101);

    // RdS miss into an invalid way, then a hit from another core
    install(0, 1, REQ_RDS, a, GRANT_E, way);
    drain();
    if (way != 0) fail($sformatf("first victim way %0d, expected 0", way));

    // hit latency at no load
    rsp_log.delete();
    rsp_cyc_log.delete();
    req_evt(0, 2, REQ_RDS, a, EVT_GRANT, e);
    drain();
    if (rsp_cyc_log.size() != 1) fail("hit gave no response line");
    else begin
      lat = rsp_cyc_log[0];
      if (lat > 5) fail($sformatf("hit reached P4 %0d cycles after its handshake", lat));
      $display("hit: handshake to response line %0d cycles", lat);
    end
    last_rsp(RSP_DATAE);

    // RdS with an L1-exclusive owner snoops it, the owner stays a sharer
    req_evt(1, 0, REQ_RDS, a, EVT_SNOOP, e);
    if (e.snp_op != SNP_SHARED || e.cores != 8'h01) fail("SnpShared to the owner");
    snpdone(1, 0, REQ_RDS, a, e.cores, 0);
    expect_evt(EVT_GRANT, e);
    drain();
    last_rsp(RSP_DATAS);

    // RdS with other sharers
    req_evt(2, 0, REQ_RDS, a, EVT_GRANT, e);
    drain();
    last_rsp(RSP_DATAS);

    // RdX with sharers snoops every other sharer
    req_evt(3, 0, REQ_RDX, a, EVT_SNOOP, e);
    if (e.snp_op != SNP_INV || e.cores != 8'h07) fail("SnpInv to the sharers");
    snpdone(3, 0, REQ_RDX, a, e.cores, 0);
    expect_evt(EVT_GRANT, e);
    drain();
    last_rsp(RSP_DATAM);

    // Upg from the only sharer of an E line
    req_evt(3, 1, REQ_UPG, a, EVT_GRANT, e);
    drain();
    last_rsp(RSP_GRANTX);

    // Upg from a non-sharer is served as RdX, with the owner's dirty data
    req_evt(4, 0, REQ_UPG, a, EVT_SNOOP, e);
    if (e.cores != 8'h08) fail("SnpInv to the owner for an Upg");
    snpdone(4, 0, REQ_UPG, a, e.cores, 1);
    expect_evt(EVT_GRANT, e);
    drain();
    last_rsp(RSP_DATAM);

    // a clean S line: RdS gives DataS, RdX with no other sharer goes to the home as GetX
    a = line(3, 'h102);
    install(5, 0, REQ_RDS, a, GRANT_S, way);
    req_evt(5, 1, REQ_RDS, a, EVT_GRANT, e);
    drain();
    last_rsp(RSP_DATAS);
    req_evt(5, 2, REQ_RDX, a, EVT_MISS, e);
    if (e.msg_type != MSG_GETX || e.way != way || e.victim_valid) fail("GetX miss on an S line");
    fill_line(5, 2, a, way, GRANT_M, 8'h20);
    drain();

    // RdX miss goes out as GetX
    a = line(3, 'h103);
    req_evt(6, 0, REQ_RDX, a, EVT_MISS, e);
    if (e.msg_type != MSG_GETX) fail("GetX for RdX miss");
    fill_line(6, 0, a, e.way, GRANT_M, 8'h40);
    drain();
  endtask

  task automatic test_victims();
    bank_evt_t e;
    way_t way;
    way_t ways[16];
    line_addr_t a;
    pass_t p;
    // fill set 7 with 16 lines, the even ones left held by no L1
    for (int t = 0; t < 16; t++) begin
      install(t % 8, t / 8, REQ_RDS, line(7, 'h200 + t), GRANT_E, ways[t]);
      if (t % 2 == 0) begin
        writeback(t % 8, line(7, 'h200 + t), 0);
        expect_evt(EVT_WB_DONE, e);
      end
    end
    drain();
    evt_log.delete();
    rsp_log.delete();
    rsp_cyc_log.delete();

    // a miss now picks a way with no L1 copy, dirty from the write-back
    a = line(7, 'h300);
    req_evt(0, 2, REQ_RDS, a, EVT_MISS, e);
    if (!e.victim_valid || e.victim_sharers != 0 || !e.victim_dirty)
      fail("victim should be a dirty line with no L1 copy");
    way = e.way;
    p = '0;
    p.kind = PASS_EVICT;
    p.trk = trk_of(0, 2);
    p.rac = rac_idx_t'(p.trk);
    p.way = way;
    p.addr = e.victim_addr;

    // a full write-back buffer makes the eviction retry
    wbb_full = 1;
    src_q[SRC_DONE].push_back(p);
    expect_evt(EVT_RETRY, e);
    wbb_full = 0;
    idle(2);
    src_q[SRC_DONE].push_back(p);
    expect_evt(EVT_EVICT_DONE, e);
    if (!e.dirty) fail("dirty eviction");
    fill_line(0, 2, a, way, GRANT_S, 8'h01);
    drain();

    // make every line L1-held, then the victim carries sharers and dirty L1 data
    for (int t = 0; t < 16; t++) begin
      if (model.find(
          line(
              7, 'h200 + t
          )
          ) >= 0 && model.dir[7][model.find(
          line(
              7, 'h200+t
          )
          )].sharers == 0)
        req_evt(1, 3, REQ_RDS, line(7, 'h200 + t), EVT_GRANT, e);
    end
    drain();
    evt_log.delete();
    rsp_log.delete();
    rsp_cyc_log.delete();
    a = line(7, 'h301);
    req_evt(2, 3, REQ_RDX, a, EVT_MISS, e);
    if (!e.victim_valid || e.victim_sharers == 0) fail("victim should be L1-held");
    way = e.way;
    p = '0;
    p.kind = PASS_EVICT;
    p.trk = trk_of(2, 3);
    p.rac = rac_idx_t'(p.trk);
    p.way = way;
    p.addr = e.victim_addr;
    p.has_data = 1;
    p.dirty = 1;
    p.data = random_line();
    src_q[SRC_DONE].push_back(p);
    expect_evt(EVT_EVICT_DONE, e);
    fill_line(2, 3, a, way, GRANT_M, 8'h04);
    drain();

    // one more victim, by the pseudo-LRU alone
    a = line(7, 'h302);
    req_evt(3, 3, REQ_RDS, a, EVT_MISS, e);
    way = e.way;
    p = '0;
    p.kind = PASS_EVICT;
    p.trk = trk_of(3, 3);
    p.rac = rac_idx_t'(p.trk);
    p.way = way;
    p.addr = e.victim_addr;
    src_q[SRC_DONE].push_back(p);
    expect_evt(EVT_EVICT_DONE, e);
    fill_line(3, 3, a, way, GRANT_E, 8'h08);
    drain();

    // sixteen misses in flight leave no way free, the next one retries
    for (int t = 0; t < 16; t++) begin
      req_evt(t % 8, 4 + t / 8, REQ_RDS, line(9, 'h400 + t), EVT_MISS, e);
      ways[t] = e.way;
    end
    req_evt(0, 6, REQ_RDS, line(9, 'h420), EVT_RETRY, e);
    if (e.msg_type != msg_type_e'(PASS_REQ)) fail("retry names the pass kind");
    for (int t = 0; t < 16; t++)
      fill_line(t % 8, 4 + t / 8, line(9, 'h400 + t), ways[t], GRANT_S, core_vec_t'(1) << (t % 8));
    drain();

    // every line is S with an L1 copy: a clean victim goes with no buffer entry
    req_evt(0, 6, REQ_RDS, line(9, 'h420), EVT_MISS, e);
    if (!e.victim_valid || e.victim_dirty || e.victim_sharers == 0) fail("clean L1-held victim");
    way = e.way;
    p = '0;
    p.kind = PASS_EVICT;
    p.trk = trk_of(0, 6);
    p.rac = rac_idx_t'(p.trk);
    p.way = way;
    p.addr = e.victim_addr;
    src_q[SRC_DONE].push_back(p);
    expect_evt(EVT_EVICT_DONE, e);
    if (e.dirty) fail("clean victim claimed a buffer entry");
    fill_line(0, 6, line(9, 'h420), way, GRANT_S, 8'h01);
    drain();
  endtask

  task automatic test_writebacks();
    bank_evt_t e;
    way_t way;
    line_addr_t a;
    a = line(11, 'h500);
    rsp_log.delete();
    rsp_cyc_log.delete();
    install(2, 0, REQ_RDX, a, GRANT_M, way);
    drain();
    // from a non-owner: dropped and reported
    writeback(3, a, 0);
    expect_evt(EVT_WB_DONE, e);
    drain();
    if (rsp_log.size() != 0) fail("WbAck to a non-owner");
    // from the owner while another entry holds the line
    set_lock(a, trk_of(5, 5), 0);
    writeback(2, a, 0);
    expect_evt(EVT_WB_DONE, e);
    drain();
    last_rsp(RSP_WBACK);
    set_lock(a, -1, 0);
    // the written data is what a later read returns
    req_evt(4, 0, REQ_RDS, a, EVT_GRANT, e);
    drain();
    last_rsp(RSP_DATAE);
  endtask

  task automatic test_forwards();
    bank_evt_t e;
    way_t way;
    line_addr_t a;
    line_addr_t b;
    line_addr_t c;

    // absent line
    fwd_evt(0, MSG_FWDGETS, line(13, 'h600), FWDR_NOT_HELD, e);
    fwd_evt(1, MSG_FWDGETX, line(13, 'h600), FWDR_NOT_HELD, e);
    fwd_evt(2, MSG_INV, line(13, 'h600), FWDR_NOT_HELD, e);

    // S line: gets are illegal, Inv recalls the sharers
    a = line(13, 'h601);
    install(1, 0, REQ_RDS, a, GRANT_S, way);
    drain();
    fwd_evt(3, MSG_FWDGETS, a, FWDR_ILLEGAL, e);
    fwd_evt(3, MSG_FWDGETX, a, FWDR_ILLEGAL, e);
    fwd_evt(4, MSG_INV, a, FWDR_RECALL, e);
    if (e.snp_op != SNP_INV || e.cores != 8'h02) fail("Inv recall");
    forward(4, MSG_INV, a, 1, e.cores, 0);
    expect_evt(EVT_FWD_RESULT, e);
    if (e.fwd_result != FWDR_DATA) fail("Inv done");
    drain();
    fwd_evt(5, MSG_INV, a, FWDR_NOT_HELD, e);

    // E line held exclusive by an L1: FwdGetS recalls, dirty L1 data is merged
    b = line(13, 'h602);
    install(2, 0, REQ_RDS, b, GRANT_E, way);
    drain();
    fwd_evt(6, MSG_INV, b, FWDR_ILLEGAL, e);
    fwd_evt(7, MSG_FWDGETS, b, FWDR_RECALL, e);
    if (e.snp_op != SNP_SHARED || e.cores != 8'h04) fail("FwdGetS recall");
    forward(7, MSG_FWDGETS, b, 1, e.cores, 1);
    expect_evt(EVT_FWD_RESULT, e);
    if (e.fwd_result != FWDR_DATA || !e.dirty) fail("FwdGetS done with dirty data");
    drain();
    // the line is S now, the L1 kept a copy
    req_evt(3, 0, REQ_RDS, b, EVT_GRANT, e);
    drain();
    last_rsp(RSP_DATAS);

    // M line with no L1 copy: FwdGetX sends data and leaves it
    c = line(13, 'h603);
    install(3, 1, REQ_RDX, c, GRANT_M, way);
    writeback(3, c, 0);
    expect_evt(EVT_WB_DONE, e);
    drain();
    rsp_log.delete();
    rsp_cyc_log.delete();
    fwd_evt(8, MSG_FWDGETX, c, FWDR_DATA, e);
    if (!e.dirty) fail("FwdGetX of an M line is dirty");
    drain();
    fwd_evt(8, MSG_FWDGETS, c, FWDR_NOT_HELD, e);

    // held in a local phase: wait; in a remote phase: act at once
    a = line(13, 'h604);
    install(4, 0, REQ_RDX, a, GRANT_E, way);
    drain();
    set_lock(a, trk_of(4, 0), 0);
    fwd_evt(9, MSG_FWDGETX, a, FWDR_WAIT, e);
    if (e.owner != trk_of(4, 0) || e.owner_is_fwd) fail("forward waits on the tracker");
    set_lock(a, trk_of(4, 0), 1);
    fwd_evt(9, MSG_FWDGETX, a, FWDR_RECALL, e);
    set_lock(a, -1, 0);
    forward(9, MSG_FWDGETX, a, 1, e.cores, 0);
    expect_evt(EVT_FWD_RESULT, e);
    if (e.fwd_result != FWDR_DATA) fail("FwdGetX done");
    drain();

    // write-back buffer hit
    begin
      int i;
      i = pool_index(line(13, 'h605));
      wbb_entry[i] = 3;
      fwd_evt(10, MSG_FWDGETS, line(13, 'h605), FWDR_WBB, e);
      if (e.wbb != 3) fail("buffer entry");
      fwd_evt(11, MSG_INV, line(13, 'h605), FWDR_NOT_HELD, e);
      // a request for a line in the buffer waits for it
      req_evt(5, 0, REQ_RDS, line(13, 'h605), EVT_WAIT, e);
      if (e.owner != trk_of(5, 0) || e.owner_is_fwd || e.wbb != 3) fail("wait for the buffer");
      drain();
      wbb_entry[i] = -1;
    end

    // requests meeting locks: a forward, another tracker, a mergeable GetS
    a = line(13, 'h606);
    begin
      int i;
      i = pool_index(a);
      fwd_lock[i] = 12;
      req_evt(6, 0, REQ_RDS, a, EVT_WAIT, e);
      if (!e.owner_is_fwd || e.owner != 12) fail("wait on a forward");
      fwd_lock[i] = -1;
      lock_trk[i] = trk_of(7, 7);
      lock_remote[i] = 1;
      lock_merge[i] = 1;
      req_evt(6, 1, REQ_RDS, a, EVT_MERGE, e);
      if (e.owner != trk_of(7, 7)) fail("merge owner");
      req_evt(6, 2, REQ_RDX, a, EVT_WAIT, e);
      lock_trk[i]   = -1;
      lock_merge[i] = 0;
      drain();
    end
  endtask

  task automatic test_same_set();
    bank_evt_t e;
    way_t way;
    line_addr_t a;
    line_addr_t b;
    int first;
    a = line(15, 'h700);
    b = line(15, 'h701);
    install(0, 0, REQ_RDS, a, GRANT_E, way);
    drain();
    rsp_log.delete();
    rsp_cyc_log.delete();
    // two requests to one set back to back: the second sees the first's update
    request(1, 0, REQ_RDS, a);
    request(2, 0, REQ_RDX, b);
    request(3, 0, REQ_RDS, b);
    expect_evt(EVT_SNOOP, e);
    expect_evt(EVT_MISS, e);
    first = e.way;
    expect_evt(EVT_MISS, e);
    if (e.way == first) fail("second miss took a busy way");
    drain();
    if (hold_cycles == 0) fail("no hazard hold seen");
    // the way touched last is not the next victim
    fill_line(2, 0, b, way_t'(first), GRANT_M, 8'h04);
    drain();
  endtask

  task automatic test_reservation();
    bank_evt_t e;
    line_addr_t a;
    int waited;
    a = line(17, 'h800);
    // a core with no response line is not served; other cores are
    core_block[1] = 1;
    request(1, 0, REQ_RDS, a);
    idle(10);
    if (src_q[SRC_NEW].size() != 1) fail("request issued without a response line");
    core_block[1] = 0;
    expect_evt(EVT_MISS, e);
    fill_line(1, 0, a, e.way, GRANT_S, 8'h02);
    drain();

    core_block[2] = 1;
    begin
      pass_t p;
      p = '0;
      p.kind = PASS_REQ;
      p.replay = 1;
      p.trk = trk_of(2, 0);
      p.op = REQ_RDS;
      p.addr = a;
      src_q[SRC_REPLAY].push_back(p);
    end
    request(3, 0, REQ_RDS, a);
    waited = 0;
    while (src_q[SRC_NEW].size() != 0 && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    if (src_q[SRC_NEW].size() != 0) fail("a blocked core stopped the bank");
    expect_evt(EVT_GRANT, e);
    if (e.trk != trk_of(3, 0)) fail("other core served first");
    core_block[2] = 0;
    expect_evt(EVT_GRANT, e);
    drain();
  endtask

  // a write-back of a core whose port stays closed leaves every slot ask to the
  // passes behind it, so back-to-back hits of other cores find their slots
  task automatic test_closed_writeback();
    way_t way;
    int retries;
    for (int k = 0; k < 8; k++) install(0, k, REQ_RDS, line(40 + k, 'hD00), GRANT_S, way);
    drain();
    core_block[6] = 1;
    writeback(6, line(50, 'hD01), 0);
    idle(6);
    retries = slot_retries;
    for (int k = 0; k < 8; k++) request(1 + k % 4, k / 4, REQ_RDS, line(40 + k, 'hD00));
    while (src_q[SRC_NEW].size() != 0) @(posedge clk);
    idle(12);
    if (slot_retries != retries)
      fail($sformatf("%0d hits lost their slot to the write-back of a closed core",
                     slot_retries - retries));
    if (src_q[SRC_WB].size() != 1) fail("write-back of a closed core issued");
    core_block[6] = 0;
    drain();
    evt_log.delete();
  endtask

  task automatic test_share();
    bank_evt_t e;
    // a flood of forwards to sets of their own still lets a request through
    for (int k = 0; k < 16; k++) forward(k, MSG_FWDGETS, line(32 + k, 'hC00), 0, '0, 0);
    request(0, 3, REQ_RDS, line(30, 'hC00));
    while (src_q[SRC_NEW].size() != 0) @(posedge clk);
    if (src_q[SRC_FWD].size() < 16 - 7)
      fail($sformatf("request waited for %0d forwards", 16 - src_q[SRC_FWD].size()));
    drain();
    evt_log.delete();
  endtask

  task automatic test_ecc();
    bank_evt_t e;
    way_t way;
    line_addr_t a;
    a = line(19, 'h900);
    // single error: corrected and reported
    @(posedge clk);
    cfg_if.ecc_inject_valid <= 1'b1;
    cfg_if.ecc_inject_bits  <= 2'b01;
    @(posedge clk);
    cfg_if.ecc_inject_valid <= 1'b0;
    model.inject_armed = 1;
    install(0, 0, REQ_RDS, a, GRANT_E, way);
    drain();
    req_evt(0, 1, REQ_RDS, a, EVT_GRANT, e);
    drain();

    // double error: poisoned data, then the poison bit set by its own pass
    a = line(19, 'h901);
    arm_double_error();
    install(2, 0, REQ_RDX, a, GRANT_M, way);
    drain();
    req_evt(2, 1, REQ_RDX, a, EVT_GRANT, e);
    drain();
    if (!model.dir[19][way].poison) fail("poison bit not set");
    req_evt(2, 2, REQ_RDX, a, EVT_GRANT, e);
    drain();
    // a full write of good data clears it
    writeback(2, a, 0);
    expect_evt(EVT_WB_DONE, e);
    drain();
    if (model.dir[19][way].poison) fail("poison bit not cleared");
    req_evt(3, 0, REQ_RDS, a, EVT_GRANT, e);
    drain();

    // a write right behind the failing read drops the pending poison update
    a = line(19, 'h902);
    arm_double_error();
    install(4, 0, REQ_RDX, a, GRANT_M, way);
    drain();
    request(4, 1, REQ_RDX, a);
    while (src_q[SRC_NEW].size() != 0) @(posedge clk);
    writeback(4, a, 0);
    expect_evt(EVT_GRANT, e);
    expect_evt(EVT_WB_DONE, e);
    drain();
    if (model.dir[19][way].poison) fail("stale poison update applied");
    req_evt(5, 0, REQ_RDS, a, EVT_GRANT, e);
    drain();
  endtask

  task automatic test_locked_ways();
    bank_evt_t e;
    way_t way;

    // only way 15 is free of locks in an empty set
    trk_ways[30] = 16'h00ff;
    fwd_ways[30] = 16'h7f00;
    idle(2);
    req_evt(4, 3, REQ_RDX, line(30, 'hC00), EVT_MISS, e);
    if (e.way != 4'd15) fail($sformatf("victim way %0d among locked ways, expected 15", e.way));
    fill_line(4, 3, line(30, 'hC00), e.way, GRANT_M, 8'h10);
    drain();

    // every way locked: the request retries
    trk_ways[30] = 16'hffff;
    idle(2);
    req_evt(5, 3, REQ_RDS, line(30, 'hC01), EVT_RETRY, e);
    drain();

    // a locked invalid way loses to a free valid line with no L1 copy
    writeback(4, line(30, 'hC00), 0);
    expect_evt(EVT_WB_DONE, e);
    drain();
    trk_ways[30] = 16'h7fff;
    fwd_ways[30] = 16'h0000;
    idle(2);
    req_evt(5, 4, REQ_RDS, line(30, 'hC02), EVT_MISS, e);
    if (e.way != 4'd15 || !e.victim_valid) fail("locked invalid way taken over a free line");
    drain();

    // forward locks alone
    trk_ways[30] = 16'h0000;
    fwd_ways[30] = 16'hbfff;
    idle(2);
    req_evt(6, 3, REQ_RDS, line(30, 'hC03), EVT_MISS, e);
    if (e.way != 4'd14) fail($sformatf("victim way %0d among forward locks, expected 14", e.way));
    way = e.way;
    fill_line(6, 3, line(30, 'hC03), way, GRANT_E, 8'h40);
    drain();
    fwd_ways[30] = '0;
    idle(2);
  endtask

  task automatic arm_double_error();
    @(posedge clk);
    cfg_if.ecc_inject_valid <= 1'b1;
    cfg_if.ecc_inject_bits  <= 2'b11;
    @(posedge clk);
    cfg_if.ecc_inject_valid <= 1'b0;
    model.inject_armed = 2;
  endtask

  task automatic test_poison_burst();
    bank_evt_t e;
    way_t way_a;
    way_t way_b;
    way_t way_c;
    line_addr_t a;
    line_addr_t b;
    line_addr_t c;
    a = line(20, 'hA00);
    b = line(21, 'hA01);
    c = line(20, 'hA02);

    // two lines stored with double errors and a clean one in the first set
    arm_double_error();
    install(1, 0, REQ_RDX, a, GRANT_M, way_a);
    drain();
    arm_double_error();
    install(2, 0, REQ_RDX, b, GRANT_M, way_b);
    drain();
    install(3, 0, REQ_RDX, c, GRANT_M, way_c);
    drain();

    // The third read is held in P1 behind the first, which closes P0, so the
    // second error is found while the first poison update still waits.
    request(1, 1, REQ_RDX, a);
    request(2, 1, REQ_RDX, b);
    request(3, 1, REQ_RDX, c);
    expect_evt(EVT_GRANT, e);
    expect_evt(EVT_GRANT, e);
    expect_evt(EVT_GRANT, e);
    drain();
    if (model.poison_owed() != 0) fail("poison update of an uncorrectable read never made");

    // both lines now read back poisoned from the directory
    req_evt(1, 2, REQ_RDX, a, EVT_GRANT, e);
    req_evt(2, 2, REQ_RDX, b, EVT_GRANT, e);
    drain();
    if (!model.dir[20][way_a].poison || !model.dir[21][way_b].poison)
      fail("poison bit not set by the model");
  endtask

  // ------------------------------------------------------------------
  // cancel, fill order and the tag write register
  function automatic pass_t fill_pass(int core, int id, line_addr_t a, way_t way, grant_e grant,
                                      core_vec_t cores);
    pass_t p;
    p = '0;
    p.kind = PASS_FILL;
    p.trk = trk_of(core, id);
    p.rac = rac_idx_t'(p.trk);
    p.addr = a;
    p.way = way;
    p.grant = grant;
    p.cores = cores;
    p.has_data = 1;
    p.data = random_line();
    return p;
  endfunction

  // waits until P0 took a pass of source src for line a, logged at index from or later
  task automatic wait_take(int src, line_addr_t a, int from, output int cyc);
    int waited;
    waited = 0;
    cyc = -1;
    while (cyc < 0) begin
      for (int i = from; i < take_log.size(); i++)
      if (cyc < 0 && take_log[i].src == src && take_log[i].pass.addr == a) cyc = take_log[i].cyc;
      if (cyc < 0) begin
        @(posedge clk);
        waited++;
        if (waited > 500) begin
          fail($sformatf("pass for %h never taken", a));
          return;
        end
      end
    end
  endtask

  task automatic wait_takes(int from, int n);
    int waited;
    waited = 0;
    while (take_log.size() < from + n && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    if (take_log.size() < from + n) fail("passes never taken");
  endtask

  // the sources of takes from index from on, in order, one a cycle
  task automatic check_take_order(int from, int srcs[], string what);
    for (int i = 0; i < srcs.size(); i++) begin
      if (take_log.size() <= from + i) begin
        fail($sformatf("%s: take %0d missing", what, i));
        return;
      end
      if (take_log[from+i].src != srcs[i])
        fail($sformatf("%s: take %0d from source %0d, expected %0d", what, i, take_log[from+i].src,
                       srcs[i]));
      if (i > 0 && take_log[from+i].cyc != take_log[from].cyc + i)
        fail($sformatf("%s: take %0d %0d cycles after the first, expected %0d", what, i,
                       take_log[from+i].cyc - take_log[from].cyc, i));
    end
  endtask

  function automatic void no_slot_reserved(string what);
    for (int c = 0; c < NUM_CORES; c++)
    for (int k = 0; k < RSP_LINES; k++)
    if (slot_state[c][k] == 1) fail($sformatf("%s: slot %0d of core %0d still reserved", what, k, c));
  endfunction

  task automatic test_cancel();
    bank_evt_t e;
    way_t way;
    line_addr_t a;
    line_addr_t b;
    int kills;
    int slots;
    int held;
    a = line(23, 'hE00);
    b = line(23, 'hE01);
    cancel_requeue = 0;
    install(0, 0, REQ_RDS, a, GRANT_S, way);
    drain();
    evt_log.delete();
    rsp_log.delete();
    rsp_cyc_log.delete();
    kills = kill_count;
    slots = kill_slot_count;

    // a hit that ingress cancels makes no event and no response
    cancel_plan.push_back(1);
    request(1, 0, REQ_RDS, a);
    drain();
    if (kill_count != kills + 1) fail("request not cancelled");
    if (evt_log.size() != 0) fail("cancelled hit made an event");
    if (rsp_log.size() != 0) fail("cancelled hit wrote a response line");
    no_slot_reserved("cancelled hit");
    // and did not make core 1 a sharer: core 0 alone holds the S line, so its
    // RdX goes to the home instead of snooping core 1
    req_evt(0, 1, REQ_RDX, a, EVT_MISS, e);
    if (e.way != way || e.victim_valid) fail("GetX of the only sharer");
    fill_line(0, 1, a, way, GRANT_M, 8'h01);
    drain();

    // a miss that ingress cancels claims no way and touches no pseudo-LRU bit
    cancel_plan.push_back(1);
    request(2, 0, REQ_RDS, b);
    drain();
    if (evt_log.size() != 0) fail("cancelled miss made an event");
    no_slot_reserved("cancelled miss");
    req_evt(2, 0, REQ_RDS, b, EVT_MISS, e);
    fill_line(2, 0, b, e.way, GRANT_S, 8'h04);
    drain();
    evt_log.delete();

    // the request behind a pass of its set is held in P1 when ingress cancels it
    held = kill_held_count;
    cancel_plan.push_back(0);
    cancel_plan.push_back(1);
    request(3, 0, REQ_RDS, b);
    request(4, 0, REQ_RDS, b);
    expect_evt(EVT_GRANT, e);
    if (e.trk != trk_of(3, 0)) fail("grant for the cancelled request");
    drain();
    if (evt_log.size() != 0) fail("cancelled request held in P1 made an event");
    if (kill_held_count == held) fail("no cancel met a pass held in P1");
    no_slot_reserved("cancelled held request");
    last_rsp(RSP_DATAS);
    if (rsp_log.size() != 0) fail("cancelled held request wrote a response line");

    // back to back takes, every other one cancelled
    evt_log.delete();
    cancel_plan = {1, 0, 1, 0, 1, 1, 0};
    request(5, 0, REQ_RDS, line(24, 'hE02));
    request(5, 1, REQ_RDS, line(24, 'hE03));
    request(6, 0, REQ_RDS, b);
    request(6, 1, REQ_RDS, a);
    request(7, 0, REQ_RDX, line(25, 'hE04));
    request(7, 1, REQ_RDX, b);
    request(7, 2, REQ_RDS, line(25, 'hE05));
    drain();
    if (evt_log.size() != 3) fail($sformatf("%0d events for 3 requests not cancelled", evt_log.size()));
    no_slot_reserved("cancelled back to back");
    if (kill_slot_count == slots) fail("no cancelled request gave back a slot");
    evt_log.delete();
    rsp_log.delete();
    rsp_cyc_log.delete();
  endtask

  task automatic test_fill_order();
    bank_evt_t e;
    way_t way;
    line_addr_t h[3];
    line_addr_t x[4];
    way_t wx[4];
    int from;
    int t0;
    int lat_new;
    int lat_fill;
    // lines that their sharer's RdS hits, in sets of their own
    for (int k = 0; k < 3; k++) begin
      h[k] = line(26 + k, 'hF00);
      install(k, 4, REQ_RDS, h[k], GRANT_S, way);
    end
    for (int k = 0; k < 4; k++) begin
      x[k] = line(49 + k, 'hF01);
      req_evt(4 + k, 4, REQ_RDX, x[k], EVT_MISS, e);
      wx[k] = e.way;
    end
    drain();
    evt_log.delete();

    // a fill in its first cycle on offer goes after a new request, then first again
    from = take_log.size();
    src_q[SRC_FILL].push_back(fill_pass(4, 4, x[0], wx[0], GRANT_M, 8'h10));
    request(0, 5, REQ_RDS, h[0]);
    request(1, 5, REQ_RDS, h[1]);
    request(2, 5, REQ_RDS, h[2]);
    wait_takes(from, 4);
    check_take_order(from, '{SRC_NEW, SRC_FILL, SRC_NEW, SRC_NEW}, "fill and new requests");
    drain();

    // it keeps its place above every other source
    from = take_log.size();
    src_q[SRC_FILL].push_back(fill_pass(5, 4, x[1], wx[1], GRANT_M, 8'h20));
    forward(1, MSG_FWDGETS, line(52, 'hF02), 0, '0, 0);
    request(0, 6, REQ_RDS, h[0]);
    wait_takes(from, 3);
    check_take_order(from, '{SRC_FILL, SRC_FWD, SRC_NEW}, "fill, forward and new request");
    drain();

    // and above a replay, with a new request waiting
    from = take_log.size();
    src_q[SRC_FILL].push_back(fill_pass(6, 4, x[2], wx[2], GRANT_M, 8'h40));
    request(0, 7, REQ_RDS, h[0]);
    begin
      pass_t p;
      p = '0;
      p.kind = PASS_REQ;
      p.replay = 1;
      p.trk = trk_of(1, 7);
      p.op = REQ_RDS;
      p.addr = h[1];
      src_q[SRC_REPLAY].push_back(p);
    end
    wait_takes(from, 3);
    check_take_order(from, '{SRC_FILL, SRC_REPLAY, SRC_NEW}, "fill, replay and new request");
    drain();

    // with nothing else on offer a fill goes in its first cycle, as a new request does
    from = take_log.size();
    t0 = cycle;
    request(1, 6, REQ_RDS, h[1]);
    wait_takes(from, 1);
    lat_new = take_log[from].cyc - t0;
    drain();
    from = take_log.size();
    t0 = cycle;
    src_q[SRC_FILL].push_back(fill_pass(7, 4, x[3], wx[3], GRANT_M, 8'h80));
    wait_takes(from, 1);
    lat_fill = take_log[from].cyc - t0;
    if (lat_fill != lat_new)
      fail($sformatf("lone fill taken after %0d cycles, a lone request after %0d", lat_fill,
                     lat_new));
    drain();
    evt_log.delete();
    rsp_log.delete();
    rsp_cyc_log.delete();
  endtask

  // Fills back to back to one set, with traffic that keeps P0 busy (so the
  // tag write register stays loaded) or reads of the same set (held in P1,
  // so it drains), and reads of the new lines right behind the fills.
  task automatic test_tag_register();
    bank_evt_t e;
    way_t way;
    line_addr_t h[4];
    line_addr_t r[4];
    for (int k = 0; k < 4; k++) begin
      h[k] = line(53 + k, 'hF10);
      install(k, 6, REQ_RDS, h[k], GRANT_S, way);
      r[k] = line(36 + k, 'hF11);
      install(4 + k, 6, REQ_RDS, r[k], GRANT_S, way);
    end
    drain();
    evt_log.delete();
    for (int v = 0; v < 16; v++) begin
      int s;
      int gap;
      bit same;
      line_addr_t a;
      line_addr_t b;
      line_addr_t c;
      way_t wa;
      way_t wb;
      way_t wc;
      int from;
      int ta;
      int tb;
      s = v % 4;
      gap = v % 8;
      same = v >= 8;
      a = line(36 + s, 'hE40 + 3 * v);
      b = line(36 + s, 'hE41 + 3 * v);
      c = line(57 + s, 'hE42 + 3 * v);
      req_evt(1, 7, REQ_RDS, a, EVT_MISS, e);
      wa = e.way;
      req_evt(2, 7, REQ_RDS, b, EVT_MISS, e);
      wb = e.way;
      if (wb == wa) fail("second miss of a set took a busy way");
      req_evt(3, 7, REQ_RDS, c, EVT_MISS, e);
      wc = e.way;
      drain();
      evt_log.delete();
      from = take_log.size();
      src_q[SRC_FILL].push_back(fill_pass(1, 7, a, wa, GRANT_S, 8'h02));
      for (int k = 0; k < 8; k++) begin
        if (same && k % 2 == 1) request(k, 0, REQ_RDS, r[s]);
        else request(k, 0, REQ_RDS, h[k%4]);
      end
      wait_take(SRC_FILL, a, from, ta);
      idle(gap);
      src_q[SRC_FILL].push_back(fill_pass(2, 7, b, wb, GRANT_S, 8'h04));
      src_q[SRC_FILL].push_back(fill_pass(3, 7, c, wc, GRANT_S, 8'h08));
      if (v % 2 == 1) request(5, 1, REQ_RDS, a);
      wait_take(SRC_FILL, b, from, tb);
      request(6, 1, REQ_RDS, b);
      request(7, 1, REQ_RDS, a);
      request(0, 1, REQ_RDS, r[s]);
      drain();
      evt_log.delete();
      // every line of the set is found
      req_evt(0, 2, REQ_RDS, a, EVT_GRANT, e);
      req_evt(0, 3, REQ_RDS, b, EVT_GRANT, e);
      req_evt(0, 4, REQ_RDS, c, EVT_GRANT, e);
      req_evt(0, 5, REQ_RDS, r[s], EVT_GRANT, e);
      drain();
      evt_log.delete();
    end
    $display("tag write register: forced %0d drained %0d (with P1 held: loaded %0d drained %0d)",
             cov_tw_force, cov_tw_drain, cov_tw_load_held, cov_tw_drain_held);
    $display("tag reads bypassed: from the register %0d (fills %0d), from P2 %0d", cov_tw_bypass,
             cov_tw_fill_bypass, cov_p2_bypass);
    if (cov_tw_force == 0 || cov_tw_drain == 0 || cov_tw_load_held == 0 ||
        cov_tw_drain_held == 0 || cov_tw_bypass == 0 || cov_tw_fill_bypass == 0 ||
        cov_p2_bypass == 0)
      fail("a case of the tag write register was not reached");
    rsp_log.delete();
    rsp_cyc_log.delete();
  endtask

  // reset asserted in the middle of traffic, with every bookkeeping queue cleared
  task automatic reset_start();
    rst_n <= 1'b0;
    @(posedge clk);
    for (int k = 0; k < NUM_SRC; k++) src_q[k].delete();
    accepted.delete();
    exp_rsp.delete();
    exp_wbb.delete();
    exp_fwd.delete();
    exp_err.delete();
    dir_writes.delete();
    wbb_claims.delete();
    evt_log.delete();
    rsp_log.delete();
    rsp_cyc_log.delete();
    killed_q.delete();
    cancel_plan.delete();
    for (int c = 0; c < NUM_CORES; c++) for (int k = 0; k < RSP_LINES; k++) slot_state[c][k] = 0;
  endtask

  task automatic reset_midway();
    reset_start();
    do_reset();
  endtask

  // a reset while the tag write register holds a fill's tags: the sweep
  // leaves every way invalid, so the line misses into way 0 after it
  task automatic test_tag_reset();
    bank_evt_t e;
    line_addr_t a;
    way_t wa;
    int from;
    int ta;
    int loaded;
    loaded = cov_tw_reset;
    for (int v = 0; v < 4; v++) begin
      a = line(61, 'hE80 + v);
      req_evt(1, 0, REQ_RDS, a, EVT_MISS, e);
      wa = e.way;
      drain();
      evt_log.delete();
      from = take_log.size();
      src_q[SRC_FILL].push_back(fill_pass(1, 0, a, wa, GRANT_E, 8'h02));
      for (int k = 0; k < 8; k++) request(k, 1, REQ_RDS, line(62 + k, 'hE90 + v));
      wait_take(SRC_FILL, a, from, ta);
      idle(1 + v);
      reset_midway();
      req_evt(1, 0, REQ_RDS, a, EVT_MISS, e);
      if (e.way != 0 || e.victim_valid) fail("a line of the tag write register survived the reset");
      fill_line(1, 0, a, e.way, GRANT_E, 8'h02);
      drain();
      req_evt(1, 1, REQ_RDS, a, EVT_GRANT, e);
      req_evt(2, 1, REQ_RDS, line(61, 'hE80 + v + 1), EVT_MISS, e);
      if (e.way == 0 || e.victim_valid) fail("second line after the reset");
      drain();
      evt_log.delete();
    end
    if (cov_tw_reset == loaded) fail("no reset met a loaded tag write register");
    rsp_log.delete();
    rsp_cyc_log.delete();
  endtask

  // ------------------------------------------------------------------
  task automatic test_random();
    int outstanding;
    line_addr_t pool_lines[40];
    int end_cycle;
    pass_t p;
    for (int i = 0; i < 40; i++) pool_lines[i] = line((i % 2 == 0) ? 21 : 22, 'hA00 + i / 2);
    reactions_on = 1;
    end_cycle = cycle + RANDOM_CYCLES;
    while (cycle < end_cycle) begin
      @(posedge clk);
      outstanding = 0;
      foreach (trk_busy[i]) outstanding += trk_busy[i];

      // new requests
      if (src_q[SRC_NEW].size() < 2 && outstanding < 40 && $urandom_range(99) < 40) begin
        int t;
        t = $urandom_range(NUM_TRK - 1);
        if (!trk_busy[t]) begin
          trk_busy[t] = 1;
          p = '0;
          p.kind = PASS_REQ;
          p.trk = trk_idx_t'(t);
          p.addr = pool_lines[$urandom_range(39)];
          case ($urandom_range(
              3
          ))
            0, 1: p.op = REQ_RDS;
            2: p.op = REQ_RDX;
            default: p.op = REQ_UPG;
          endcase
          src_q[SRC_NEW].push_back(p);
        end
      end

      // write-backs: mostly from the owner, some stray
      if ($urandom_range(99) < 4) begin
        int c;
        int k;
        line_addr_t la;
        la = pool_lines[$urandom_range(39)];
        k  = model.find(la);
        c  = $urandom_range(7);
        if (k >= 0 && model.dir[addr_set(la)][k].l1_excl && $urandom_range(9) != 0) begin
          for (int j = 0; j < 8; j++) if (model.dir[addr_set(la)][k].sharers[j]) c = j;
        end
        if (!wb_busy[c]) begin
          wb_busy[c] = 1;
          writeback(c, la, 0);
        end
      end

      // forwards
      if ($urandom_range(99) < 3) begin
        int f;
        f = $urandom_range(NUM_FWD - 1);
        if (!fwd_busy[f]) begin
          fwd_busy[f] = 1;
          case ($urandom_range(
              2
          ))
            0: forward(f, MSG_FWDGETS, pool_lines[$urandom_range(39)], 0, '0, 0);
            1: forward(f, MSG_FWDGETX, pool_lines[$urandom_range(39)], 0, '0, 0);
            default: forward(f, MSG_INV, pool_lines[$urandom_range(39)], 0, '0, 0);
          endcase
        end
      end

      // ways locked by other transactions, changed while no pass of the set is in flight
      if ($urandom_range(99) < 2) begin
        set_t locked_set;
        locked_set = set_t'($urandom_range(22, 21));
        if (!set_in_flight(locked_set)) begin
          trk_ways[locked_set] = NUM_WAYS'($urandom() & $urandom() & $urandom());
          fwd_ways[locked_set] = NUM_WAYS'($urandom() & $urandom() & $urandom() & $urandom());
        end
      end

      // backpressure
      if ($urandom_range(99) < 2) core_block[$urandom_range(7)] = 1;
      if ($urandom_range(99) < 10) core_block = '0;
      wbb_full = ($urandom_range(99) < 5);
    end

    // let it all finish
    core_block = '0;
    wbb_full   = 0;
    begin
      int waited;
      waited = 0;
      while ((actions.size() != 0 || accepted.size() != 0 ||
              src_q[0].size() + src_q[1].size() + src_q[2].size() + src_q[3].size() +
              src_q[4].size() + src_q[5].size() != 0) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 20000) fail("random traffic did not finish");
    end
    drain();
    foreach (trk_busy[i]) if (trk_busy[i]) fail($sformatf("tracker entry %0d never finished", i));
    reactions_on = 0;
  endtask

  // ------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new(BANK);
    cycle = 0;
    pool_used = 0;
    reactions_on = 0;
    core_block = '0;
    wbb_full = 0;
    hold_cycles = 0;
    rsp_count = 0;
    cancel_count = 0;
    slot_retries = 0;
    cancel_pct = 0;
    cancel_requeue = 0;
    kill_count = 0;
    kill_slot_count = 0;
    kill_held_count = 0;
    cov_tw_force = 0;
    cov_tw_drain = 0;
    cov_tw_load_held = 0;
    cov_tw_drain_held = 0;
    cov_tw_bypass = 0;
    cov_tw_fill_bypass = 0;
    cov_p2_bypass = 0;
    cov_tw_reset = 0;
    wb_wait_cyc = -1;
    for (int c = 0; c < NUM_CORES; c++) short_cyc[c] = -1;
    rsp_if.rsv_grant = 1'b0;
    rsp_if.rsv_slot = '0;
    rsp_if.rsp_full = '1;
    for (int c = 0; c < NUM_CORES; c++) for (int k = 0; k < RSP_LINES; k++) slot_state[c][k] = 0;
    for (int k = 0; k < NUM_WBB; k++) wbb_state[k] = 0;
    for (int k = 0; k < NUM_SETS; k++) begin
      trk_ways[k] = '0;
      fwd_ways[k] = '0;
    end
    for (int k = 0; k < 16; k++) evt_count[k] = 0;
    for (int k = 0; k < 8; k++) fwdr_count[k] = 0;
    cfg_if.cluster_id = '0;
    cfg_if.epoch = '0;
    cfg_if.backoff_base = 8'd4;
    cfg_if.esc_threshold = 4'd4;
    cfg_if.ecc_inject_valid = 1'b0;
    cfg_if.ecc_inject_bits = '0;
    init_if.fabric_open = 1'b1;
    init_if.ports_open = 1'b1;
    rst_n = 1'b0;

    do_reset();
    test_hits();
    test_victims();
    test_writebacks();
    test_forwards();
    test_same_set();
    test_reservation();
    test_closed_writeback();
    test_share();
    test_ecc();
    test_poison_burst();
    test_locked_ways();
    test_cancel();
    test_fill_order();
    test_tag_register();
    test_tag_reset();

    // reset in the middle of traffic, then a request waiting for the first cycle after the sweep
    request(0, 7, REQ_RDS, line(25, 'hB00));
    request(1, 7, REQ_RDX, line(25, 'hB01));
    writeback(2, line(25, 'hB02), 0);
    idle(2);
    reset_start();
    request(0, 7, REQ_RDS, line(25, 'hB00));
    do_reset();
    begin
      bank_evt_t e;
      expect_evt(EVT_MISS, e);
      if (e.way != 0 || e.victim_valid) fail("directory not clear after the sweep");
      fill_line(0, 7, line(25, 'hB00), e.way, GRANT_E, 8'h01);
      drain();
    end
    evt_log.delete();
    rsp_log.delete();
    rsp_cyc_log.delete();

    cancel_pct = 8;
    cancel_requeue = 1;
    test_random();
    drain();

    $display(
        "events: grant %0d wait %0d merge %0d snoop %0d miss %0d wb %0d evict %0d fill %0d fwd %0d retry %0d",
        evt_count[EVT_GRANT], evt_count[EVT_WAIT], evt_count[EVT_MERGE], evt_count[EVT_SNOOP],
        evt_count[EVT_MISS], evt_count[EVT_WB_DONE], evt_count[EVT_EVICT_DONE],
        evt_count[EVT_FILL_DONE], evt_count[EVT_FWD_RESULT], evt_count[EVT_RETRY]);
    $display("forward results: not held %0d wait %0d recall %0d data %0d wbb %0d illegal %0d",
             fwdr_count[FWDR_NOT_HELD], fwdr_count[FWDR_WAIT], fwdr_count[FWDR_RECALL],
             fwdr_count[FWDR_DATA], fwdr_count[FWDR_WBB], fwdr_count[FWDR_ILLEGAL]);
    for (int c = 0; c < NUM_CORES; c++)
    for (int k = 0; k < RSP_LINES; k++)
    if (slot_state[c][k] == 1) fail($sformatf("slot %0d of core %0d still reserved", k, c));
    $display("response lines %0d, cancels %0d, retries for a slot %0d, hold cycles %0d",
             rsp_count, cancel_count, slot_retries, hold_cycles);
    $display("killed requests %0d, slots they gave back %0d, killed while held in P1 %0d",
             kill_count, kill_slot_count, kill_held_count);
    $display("tag write register: forced %0d drained %0d, reads from it %0d, loaded at a reset %0d",
             cov_tw_force, cov_tw_drain, cov_tw_bypass, cov_tw_reset);
    finish("bank");
  end

  initial begin
    #20000000;
    $fatal(1, "FAIL: timeout");
  end

endmodule
