module tb;
  import bd_pkg::*;
  import bd_unit_pkg::*;

  localparam int WAYS = 2;
  localparam int POOL = 12;
  localparam int WBB_SIZE = 3;
  localparam int GRANT_BOUND = 6000;
  localparam int RELEASE_BOUND = 3000;
  localparam int SET_KEYS = NUM_BANKS << SET_W;
  // cycles a lookup may still name a holder after the testbench saw it go
  localparam int RECORD_SLACK = 2;
  localparam int VICTIM_SLACK = 300;
  localparam int RESET_CYCLES = 3;
  localparam int SNP_CTL_W = 5 + 2 * TRK_W + CORE_W + BANK_W;

  typedef enum int {
    L1_I,
    L1_S,
    L1_E,
    L1_M
  } l1_state_e;

  typedef struct {
    bit valid;
    bit busy;
    line_addr_t addr;
    cl_state_e state;
    core_vec_t sharers;
    bit excl;
  } dir_way_t;

  typedef struct {
    bit active;
    core_req_op_e op;
    line_addr_t addr;
    longint issued;
    bit granted;
    bit acked;
  } request_t;

  typedef struct {
    longint due;
    int kind;
    int core;
    int trk;
    core_rsp_op_e rsp;
    srsp_line_t msg;
  } action_t;

  typedef struct {
    bit main;
    line_addr_t addr;
    int fill;
    longint way_since;
    bit victim;
    line_addr_t victim_addr;
    bit wait_merge;
    core_vec_t pending;
    core_vec_t snooped;
    bit has_data;
    line_t data;
    bit poison;
  } lock_t;

  // a hold that outlives its GrantAck, until the release engine hands the line on
  typedef struct {
    bit active;
    line_addr_t addr;
    int fill;
    bit fill_wait;
    longint since;
    longint way_since;
    longint acked_at;
    longint fill_at;
  } record_t;

  typedef struct {
    bit active;
    int fill;
    line_addr_t addr;
    msg_type_e msg;
    bit victim_out;
    bit data_in;
    longint data_at;
    longint data_due;
    longint write_due;
    bit lost_race;
    bit has_data;
    grant_e grant;
    way_t way;
    int readers[$];
    int serve[$];
    longint serve_due;
    bit fill_done;
  } rac_t;

  typedef enum int {
    FWD_IDLE,
    FWD_QUEUED,
    FWD_WAIT,
    FWD_RECALL,
    FWD_DONE_QUEUED
  } fwd_phase_e;

  typedef struct {
    fwd_phase_e phase;
    line_addr_t addr;
    msg_type_e kind;
    longint due;
  } fwd_t;

  typedef struct {
    line_addr_t addr;
    longint retire;
  } wbb_t;

  typedef struct {
    syndrome_e syndrome;
    core_t core;
    line_addr_t addr;
  } err_expect_t;

  // a request in a core's ingress port register or queued behind it
  typedef struct {
    int t;
    core_req_op_e op;
    line_addr_t addr;
    bit follow;
  } port_req_t;

  // the tracker's SRSP intake register of one core
  typedef struct {
    bit valid;
    srsp_line_t msg;
    longint since;
    bit waited;
  } intake_t;

  // a lookup that missed a release record, judged in the next cycle
  typedef struct {
    int t;
    line_addr_t addr;
    string what;
  } late_check_t;

  // a lookup or a miss in the set that a directed case watches
  typedef struct {
    longint at;
    line_addr_t addr;
    bit hit;
    trk_idx_t owner;
    bit remote;
    bit mergeable;
    logic [NUM_WAYS-1:0] locked;
  } lookup_note_t;

  typedef struct {
    longint looked;
    int t;
    way_t way;
    bit victim;
    line_addr_t victim_addr;
  } miss_note_t;

  // a held GrantAck sent, or a request issued, a given number of cycles after the watched fill
  // is known to leave P1 at the next edge
  typedef struct {
    int after;
    bit request;
    int core;
    int id;
    core_req_op_e op;
    line_addr_t addr;
  } aimed_t;

  localparam int ACT_INSTALL = 0;
  localparam int ACT_SRSP = 1;

  // clock and reset
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial run_clock(clk);

  // design under test
  bd_trk_alloc_if alloc ();
  bd_lookup_if lookup[NUM_BANKS] ();
  bd_evt_if evt[NUM_BANKS] ();
  bd_pass_ctl_if done[NUM_BANKS] ();
  bd_pass_ctl_if replay[NUM_BANKS] ();
  bd_snp_if snp[NUM_CORES] ();
  bd_srsp_if srsp[NUM_CORES] ();
  bd_srsp_ctl_if trk_srsp[NUM_CORES] ();
  bd_snp_data_if snp_data ();
  bd_wake_if wake ();
  bd_err_if err ();
  line_t snp_line[NUM_BANKS];

  bd_tracker dut (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc.trk),
      .lookup(lookup),
      .evt(evt),
      .done(done),
      .replay(replay),
      .snp(snp),
      .srsp(trk_srsp),
      .snp_data(snp_data.trk),
      .wake(wake.trk),
      .rsp_full(rsp_full_d),
      .err(err.src)
  );

  bd_snp_data u_snp_data (
      .clk(clk),
      .rst_n(rst_n),
      .srsp(srsp),
      .ctl(snp_data.data),
      .pass_data(snp_line)
  );

  // flat copies of the interface arrays
  logic [NUM_BANKS-1:0] lk_hit;
  trk_idx_t lk_owner[NUM_BANKS];
  logic [NUM_BANKS-1:0] lk_remote;
  logic [NUM_BANKS-1:0] lk_mergeable;
  logic [NUM_WAYS-1:0] lk_locked[NUM_BANKS];
  logic [NUM_BANKS-1:0] done_valid;
  pass_t done_pass[NUM_BANKS];
  logic [NUM_BANKS-1:0] replay_valid;
  pass_t replay_pass[NUM_BANKS];
  logic [NUM_CORES-1:0] snp_valid;
  snoop_t snp_msg[NUM_CORES];
  logic [NUM_CORES-1:0] srsp_ready;

  logic [NUM_BANKS-1:0] lk_valid_d;
  line_addr_t lk_addr_d[NUM_BANKS];
  logic [NUM_BANKS-1:0] evt_valid_d;
  bank_evt_t evt_d[NUM_BANKS];
  logic [NUM_CORES-1:0] snp_ready_d;
  logic [NUM_CORES-1:0] srsp_valid_d;
  srsp_line_t srsp_d[NUM_CORES];
  logic wbb_retire_d;
  line_addr_t wbb_retire_addr_d;
  logic [NUM_RAC-1:0] rac_filling_d;
  logic [NUM_TRK-1:0] rac_served_d;
  logic [NUM_RAC-1:0] rac_merge_closed_d;

  // every input of the design changes at the falling edge, so no simulator sees a race with
  // the rising edge that its flops and assertions sample
  logic [NUM_BANKS-1:0] lk_valid_n;
  line_addr_t lk_addr_n[NUM_BANKS];
  logic [NUM_BANKS-1:0] p1_load_n;
  line_addr_t p1_next_addr_n[NUM_BANKS];
  logic [NUM_BANKS-1:0] p1_next_valid_n;
  logic [NUM_BANKS-1:0] evt_valid_n;
  bank_evt_t evt_n[NUM_BANKS];
  logic [NUM_BANKS-1:0] done_ready_n;
  logic [NUM_BANKS-1:0] replay_ready_n;
  logic [NUM_CORES-1:0] snp_ready_n;
  logic [NUM_CORES-1:0] srsp_valid_n;
  srsp_line_t srsp_n[NUM_CORES];

  // outputs as they stood at the falling edge
  logic [NUM_BANKS-1:0] done_valid_f;
  pass_t done_pass_f[NUM_BANKS];
  logic [NUM_BANKS-1:0] replay_valid_f;
  pass_t replay_pass_f[NUM_BANKS];
  logic [NUM_BANKS-1:0] lk_hit_f;
  trk_idx_t lk_owner_f[NUM_BANKS];
  logic [NUM_BANKS-1:0] lk_remote_f;
  logic [NUM_BANKS-1:0] lk_mergeable_f;
  logic [NUM_WAYS-1:0] lk_locked_f[NUM_BANKS];
  logic [NUM_CORES-1:0] snp_valid_f;
  snoop_t snp_msg_f[NUM_CORES];
  logic [NUM_CORES-1:0] srsp_ready_f;
  logic [NUM_TRK-1:0] busy_f;
  logic [NUM_TRK-1:0] await_f;
  logic [NUM_TRK-1:0] rel_main_f;
  line_addr_t [NUM_TRK-1:0] rel_addr_f;
  logic [NUM_FWD-1:0] fwd_wake_f;
  logic err_valid_f;
  err_rec_t err_rec_f;
  logic [SNP_CTL_W-1:0] snp_ctl_f;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_io
    assign lookup[b].valid = lk_valid_n[b];
    assign lookup[b].addr = lk_addr_n[b];
    assign lookup[b].p1_load = p1_load_n[b];
    assign lookup[b].p1_next_addr = p1_next_addr_n[b];
    assign lookup[b].p1_next_valid = p1_next_valid_n[b];
    assign lk_hit[b] = lookup[b].trk_hit;
    assign lk_owner[b] = lookup[b].trk_owner;
    assign lk_remote[b] = lookup[b].trk_remote;
    assign lk_mergeable[b] = lookup[b].trk_mergeable;
    assign lk_locked[b] = lookup[b].trk_locked_ways;
    assign evt[b].valid = evt_valid_n[b];
    assign evt[b].evt = evt_n[b];
    // passes joined to their lines as at the top
    assign done_valid[b] = done[b].valid;
    assign done_pass[b] = join_pass(done[b].pass, snp_line[b]);
    assign done[b].ready = done_ready_n[b];
    assign replay_valid[b] = replay[b].valid;
    assign replay_pass[b] = join_pass(replay[b].pass, '0);
    assign replay[b].ready = replay_ready_n[b];
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_io
    assign snp_valid[c] = snp[c].valid;
    assign snp_msg[c] = snp[c].snp;
    assign snp[c].ready = snp_ready_n[c];
    assign srsp[c].valid = srsp_valid_n[c];
    assign srsp[c].srsp = srsp_n[c];
    assign trk_srsp[c].valid = srsp[c].valid;
    assign trk_srsp[c].srsp = srsp_ctl(srsp[c].srsp);
    assign srsp[c].ready = trk_srsp[c].ready;
    assign srsp_ready[c] = srsp[c].ready;
  end

  // testbench state
  int unsigned rng;
  dir_way_t dir[SET_KEYS][WAYS];
  l1_state_e l1[NUM_CORES][POOL];
  line_t l1_data[NUM_CORES][POOL];
  line_addr_t pool[POOL];
  int pool_size;
  request_t req[NUM_TRK];
  lock_t lock[NUM_TRK];
  longint lock_since[NUM_TRK];
  record_t record[NUM_TRK];
  rac_t rac[NUM_TRK];
  rac_t loaded[NUM_TRK];
  int fill_serial;
  bit fill_complete[int];
  bit fill_reg[NUM_BANKS];
  longint way_freed[SET_KEYS][WAYS];
  fwd_t fwd[NUM_FWD];
  wbb_t wbb[$];
  line_addr_t wbb_retire_queue[$];
  action_t actions[$];
  srsp_line_t srsp_queue[NUM_CORES][$];
  intake_t intake[NUM_CORES];
  pass_t tb_queue[NUM_BANKS][$];
  port_req_t port_queue[NUM_CORES][$];
  bit port_alloc[NUM_CORES];
  bit port_pending[NUM_TRK];
  pass_t p1[NUM_BANKS];
  logic [NUM_BANKS-1:0] p1_valid;
  bit p1_open[NUM_BANKS];
  bit shown_valid[NUM_BANKS];
  pass_t shown_pass[NUM_BANKS];
  pass_t p2[NUM_BANKS];
  logic [NUM_BANKS-1:0] p2_valid;
  bit p3_valid[NUM_BANKS];
  line_addr_t p3_addr[NUM_BANKS];
  bit p4_valid[NUM_BANKS];
  line_addr_t p4_addr[NUM_BANKS];
  logic [NUM_BANKS-1:0] p2_hit;
  trk_idx_t p2_owner[NUM_BANKS];
  logic [NUM_BANKS-1:0] p2_remote;
  logic [NUM_BANKS-1:0] p2_mergeable;
  logic [NUM_WAYS-1:0] p2_locked[NUM_BANKS];
  int sel[NUM_BANKS];
  err_expect_t err_expect[$];
  int errors_seen;
  int grants;
  int snoops_done;
  int evicts;
  int merges;
  int merges_refused;
  int reader_serves;
  int early_acks;
  int locked_victims;
  int waits;
  int fwd_waits;
  int fwd_wakes;
  int replays;
  int data_completions;
  int poisoned_completions;
  int data_waits;
  int grantack_waits;
  int decoys;
  int handon_lookups;
  int reset_edges;
  int reset_quiet_checks;

  // per-entry history for the directed cases
  evt_kind_e evt_log[NUM_TRK][$];
  int evt_owner_log[NUM_TRK][$];
  longint lookup_log[NUM_TRK][$];
  bit lookup_hit_log[NUM_TRK][$];
  bit decoy_seen[NUM_TRK];
  longint count_step[NUM_TRK];
  longint reported_step[NUM_TRK];
  longint take_step[NUM_TRK];
  line_addr_t take_line[NUM_TRK];
  longint alloc_step[NUM_TRK];
  longint follow_check[NUM_TRK];
  line_addr_t follow_line[NUM_TRK];
  longint evict_step[NUM_TRK];
  longint victim_kept_until[NUM_TRK];
  line_addr_t victim_gone_addr[NUM_TRK];
  longint victim_gone_at[NUM_TRK];
  line_addr_t record_gone_addr[NUM_TRK];
  longint record_gone_at[NUM_TRK];
  late_check_t late_checks[$];

  // a reset requested for the cycle a given entry's lookup is in P1
  int reset_lookup;
  int reset_owner;
  bit reset_request;
  int reset_left;
  int reset_bank;
  line_addr_t reset_line;
  bit after_reset;

  // knobs for directed cases
  bit trace;
  bit issue_random;
  bit fwd_random;
  bit garbage_random;
  bit drop_random;
  int ack_delay_max;
  int snoop_delay_max;
  bit follow_random;
  bit eager_sel;
  bit hold_ack[NUM_CORES];
  // response buffers full, and cores whose replays the bank model refuses
  core_vec_t rsp_full_d;
  bit refuse_replay[NUM_CORES];
  bit refuse_done[NUM_CORES];
  bit full_random;
  logic [BEATS-1:0] force_poison[NUM_CORES];
  bit follow_up[NUM_TRK];
  core_req_op_e follow_op[NUM_TRK];
  line_addr_t follow_addr[NUM_TRK];
  int follows_taken;
  int follows_held;
  bit hold_snoop[NUM_CORES];
  bit hold_fill[NUM_BANKS];
  int grant_order[$];
  int wake_order[$];
  int replay_count[NUM_TRK];

  // a fill whose event a directed case lines up with GrantAcks
  int aim_fill;
  int aim_bank;
  longint aim_step;
  aimed_t aimed[$];
  int watch_key;
  longint watch_fill_at;
  lookup_note_t watch_lookups[$];
  miss_note_t watch_misses[$];

  always @(negedge clk) begin
    sample_outputs();
    if (reset_request) begin
      check(lk_hit[reset_bank] && int'(lk_owner[reset_bank]) == reset_owner, $sformatf(
            "lookup of line %h in P1 at the reset does not find entry %0d", reset_line, reset_owner
            ));
      reset_model();
      reset_request = 1'b0;
      reset_left = RESET_CYCLES;
      reset_edges = 0;
      rst_n <= 1'b0;
    end else if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        after_reset = 1'b1;
      end
    end
    lk_valid_n <= lk_valid_d;
    lk_addr_n <= lk_addr_d;
    evt_valid_n <= evt_valid_d;
    evt_n <= evt_d;
    snp_ready_n <= snp_ready_d;
    srsp_valid_n <= srsp_valid_d;
    srsp_n <= srsp_d;
    wake.wbb_retire <= wbb_retire_d;
    wake.wbb_retire_addr <= wbb_retire_addr_d;
    wake.rac_filling <= rac_filling_d;
    wake.rac_served <= rac_served_d;
    wake.rac_merge_closed <= rac_merge_closed_d;
    drive_ingress();
    drive_p1();
    // the bank keeps its P1 pass while the reset is low, and the copy must clear anyway
    if (reset_left > 0) begin
      p1_load_n[reset_bank] <= 1'b0;
      p1_next_valid_n[reset_bank] <= 1'b1;
      p1_next_addr_n[reset_bank] <= reset_line;
    end
  end

  function automatic int unsigned rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int urand(input int low, input int high);
    return low + int'(rand32() % (high - low + 1));
  endfunction

  function automatic line_t rand_line();
    line_t line;
    for (int i = 0; i < LINE_W / 32; i++) line[i*32+:32] = rand32();
    return line;
  endfunction

  function automatic int pool_index(input line_addr_t addr);
    for (int i = 0; i < pool_size; i++) if (pool[i] == addr) return i;
    return -1;
  endfunction

  function automatic int set_key(input line_addr_t addr);
    return int'({addr_bank(addr), addr_set(addr)});
  endfunction

  function automatic int find_way(input line_addr_t addr);
    int key = set_key(addr);
    for (int w = 0; w < WAYS; w++) if (dir[key][w].valid && dir[key][w].addr == addr) return w;
    return -1;
  endfunction

  function automatic bit wbb_has(input line_addr_t addr);
    foreach (wbb[i]) if (wbb[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int fwd_lock(input line_addr_t addr);
    for (int f = 0; f < NUM_FWD; f++) begin
      if ((fwd[f].phase == FWD_RECALL || fwd[f].phase == FWD_DONE_QUEUED) && fwd[f].addr == addr)
        return f;
    end
    return -1;
  endfunction

  function automatic bit fwd_busy(input line_addr_t addr);
    for (int f = 0; f < NUM_FWD; f++)
    if (fwd[f].phase != FWD_IDLE && fwd[f].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // an invalidation reaching an upgrade at the home turns its answer into data
  task automatic upgrades_lose(input line_addr_t addr);
    for (int t = 0; t < NUM_TRK; t++) begin
      if (rac[t].active && rac[t].msg == MSG_UPG && rac[t].addr == addr) rac[t].lost_race = 1'b1;
    end
  endtask

  function automatic core_t trk_core(input int t);
    return core_t'(t >> TXN_ID_W);
  endfunction

  // reference lock model
  // one transaction owns a line, or the owner and readers of one fill share it (fill 0 is
  // none), and a hold lasts through its release record
  function automatic string other_hold(input int t, input line_addr_t addr, input int fill);
    for (int u = 0; u < NUM_TRK; u++) begin
      bit group = fill != 0 && lock[u].fill == fill;
      if (u != t && (lock[u].main || lock[u].wait_merge) && lock[u].addr == addr && !group)
        return $sformatf("entry %0d", u);
      if (u != t && lock[u].victim && lock[u].victim_addr == addr)
        return $sformatf("the victim lock of entry %0d", u);
      if (record[u].active && record[u].addr == addr && !(fill != 0 && record[u].fill == fill))
        return $sformatf("the release record of entry %0d", u);
    end
    return "";
  endfunction

  task automatic take_lock(input int t, input line_addr_t addr, input string what,
                           input int fill = 0);
    string other = other_hold(t, addr, fill);
    check(other == "", $sformatf(
          "%s for entry %0d on line %h while %s holds it", what, t, addr, other));
    if (!lock[t].main) lock_since[t] = cycle;
    lock[t].main = 1'b1;
    lock[t].addr = addr;
    lock[t].fill = fill;
    lock[t].way_since = cycle;
  endtask

  task automatic schedule(input action_t action);
    actions.push_back(action);
  endtask

  task automatic schedule_install(input int t, input core_rsp_op_e rsp, input int delay);
    action_t a;
    a.due  = cycle + delay;
    a.kind = ACT_INSTALL;
    a.core = trk_core(t);
    a.trk  = t;
    a.rsp  = rsp;
    schedule(a);
  endtask

  task automatic schedule_srsp(input int core, input srsp_line_t msg, input int delay);
    action_t a;
    a.due  = cycle + delay;
    a.kind = ACT_SRSP;
    a.core = core;
    a.msg  = msg;
    schedule(a);
  endtask

  task automatic expect_error(input syndrome_e syndrome, input int core, input line_addr_t addr);
    err_expect_t x;
    x.syndrome = syndrome;
    x.core = core_t'(core);
    x.addr = addr;
    err_expect.push_back(x);
  endtask

  // bank stand-in: decode of a request or a repeated decode after snoops
  function automatic bank_evt_t new_event(input evt_kind_e kind, input pass_t pass);
    bank_evt_t e = '0;
    int w = find_way(pass.addr);
    e.kind = kind;
    e.addr = pass.addr;
    e.trk  = pass.trk;
    e.rac  = rac_idx_t'(pass.trk);
    if (w >= 0) e.way = way_t'(w);
    return e;
  endfunction

  task automatic grant_line(input int t, input core_rsp_op_e rsp, output bank_evt_t e,
                            input pass_t pass);
    e = new_event(EVT_GRANT, pass);
    take_lock(t, pass.addr, "grant");
    grant_order.push_back(t);
    grants++;
    schedule_install(t, rsp, urand(2, 9));
  endtask

  task automatic decode_request(input int b, input pass_t pass, input bit own_lock,
                                output bank_evt_t e);
    int t = int'(pass.trk);
    core_t core = trk_core(t);
    core_vec_t me = core_vec_t'(1) << core;
    line_addr_t addr = pass.addr;
    int key = set_key(addr);
    int w = find_way(addr);
    int f = fwd_lock(addr);
    bit held = !own_lock && ((p2_hit[b] && int'(p2_owner[b]) != t) || f >= 0);
    core_req_op_e op = pass.op;

    if (!own_lock && wbb_has(addr)) begin
      e = new_event(EVT_WAIT, pass);
      e.owner = pass.trk;
      waits++;
      return;
    end
    if (!own_lock && op == REQ_RDS && p2_hit[b] && int'(p2_owner[b]) != t && p2_mergeable[b]) begin
      int   owner = int'(p2_owner[b]);
      rac_t home = (rac[owner].active || !loaded[owner].active) ? rac[owner] : loaded[owner];
      // the lookup is a cycle older than the decode, so data may have just arrived
      check(
          home.active && home.addr == addr && home.msg == MSG_GETS &&
                (!home.data_in || cycle - home.data_at <= 2) && req[owner].op == REQ_RDS,
          $sformatf(
          "merge of %0d onto %0d that cannot take it: active %0d msg %s data %0d at %0d op %s",
          t,
          owner,
          home.active,
          home.msg.name(),
          home.data_in,
          home.data_at,
          req[owner].op.name()
          ));
      e = new_event(EVT_MERGE, pass);
      e.owner = p2_owner[b];
      lock[t].wait_merge = 1'b1;
      lock[t].addr = addr;
      lock[t].fill = home.fill;
      return;
    end
    if (held) begin
      e = new_event(EVT_WAIT, pass);
      if (p2_hit[b] && int'(p2_owner[b]) != t) e.owner = p2_owner[b];
      else begin
        e.owner = trk_idx_t'(f);
        e.owner_is_fwd = 1'b1;
      end
      waits++;
      return;
    end

    // a request that meets an upgrade from a core that lost its copy is treated as RdX
    if (op == REQ_UPG && (w < 0 || !dir[key][w].sharers[core])) op = REQ_RDX;

    if (w >= 0 && op == REQ_RDS) begin
      if (dir[key][w].excl && dir[key][w].sharers != me && dir[key][w].sharers != '0) begin
        e = new_event(EVT_SNOOP, pass);
        e.snp_op = SNP_SHARED;
        e.cores = dir[key][w].sharers & ~me;
        take_lock(t, addr, "snoop");
        lock[t].pending  = e.cores;
        lock[t].snooped  = e.cores;
        lock[t].has_data = 1'b0;
        return;
      end
      begin
        bit alone = (dir[key][w].sharers & ~me) == '0;
        bit exclusive = alone && (dir[key][w].state inside {CL_E, CL_M});
        dir[key][w].sharers |= me;
        dir[key][w].excl = exclusive;
        grant_line(t, exclusive ? RSP_DATAE : RSP_DATAS, e, pass);
      end
      return;
    end
    if (w >= 0) begin
      core_vec_t others = dir[key][w].sharers & ~me;
      if (others != '0) begin
        e = new_event(EVT_SNOOP, pass);
        e.snp_op = SNP_INV;
        e.cores = others;
        take_lock(t, addr, "snoop");
        lock[t].pending  = others;
        lock[t].snooped  = others;
        lock[t].has_data = 1'b0;
        return;
      end
      if (dir[key][w].state inside {CL_E, CL_M}) begin
        dir[key][w].sharers = me;
        dir[key][w].excl = 1'b1;
        grant_line(t, (op == REQ_UPG) ? RSP_GRANTX : RSP_DATAM, e, pass);
        return;
      end
      dir[key][w].busy = 1'b1;
      e = new_event(EVT_MISS, pass);
      e.msg_type = MSG_UPG;
      e.way = way_t'(w);
      fill_serial++;
      take_lock(t, addr, "miss", fill_serial);
      start_rac(t, addr, MSG_UPG, 1'b1);
      rac[t].way = way_t'(w);
      return;
    end

    // tag miss, locked ways count as busy
    begin
      int pick = -1;
      bit kept_out = 1'b0;
      for (int v = 0; v < WAYS; v++) begin
        if (!dir[key][v].busy && p2_locked[b][v]) kept_out = 1'b1;
        if (!dir[key][v].valid && !dir[key][v].busy && !p2_locked[b][v] && pick < 0) pick = v;
      end
      if (pick < 0) begin
        for (int v = 0; v < WAYS; v++) begin
          if (pick < 0 && dir[key][v].valid && !dir[key][v].busy && !p2_locked[b][v] && fwd_lock(
                  dir[key][v].addr
              ) < 0)
            pick = v;
        end
      end
      if (kept_out) locked_victims++;
      if (pick < 0) begin
        e = new_event(EVT_RETRY, pass);
        e.msg_type = msg_type_e'(5'(PASS_REQ));
        return;
      end
      e = new_event(EVT_MISS, pass);
      e.msg_type = (op == REQ_RDS) ? MSG_GETS : MSG_GETX;
      e.way = way_t'(pick);
      fill_serial++;
      take_lock(t, addr, "miss", fill_serial);
      if (dir[key][pick].valid) begin
        string other;
        e.victim_valid = 1'b1;
        e.victim_addr = dir[key][pick].addr;
        e.victim_dirty = dir[key][pick].state == CL_M;
        e.victim_sharers = dir[key][pick].sharers;
        other = other_hold(t, e.victim_addr, 0);
        check(other == "", $sformatf(
              "victim %h of entry %0d chosen in way %0d while %s holds it",
              e.victim_addr,
              t,
              pick,
              other
              ));
        lock[t].victim = 1'b1;
        lock[t].victim_addr = e.victim_addr;
        lock[t].pending = e.victim_sharers;
        lock[t].snooped = e.victim_sharers;
        lock[t].has_data = 1'b0;
      end
      dir[key][pick].busy = 1'b1;
      start_rac(t, addr, e.msg_type, !e.victim_valid);
      rac[t].way = way_t'(pick);
    end
  endtask

  task automatic start_rac(input int t, input line_addr_t addr, input msg_type_e msg,
                           input bit victim_out);
    check(!rac[t].active, $sformatf("miss of entry %0d while its last request is at the home", t));
    rac[t].active = 1'b1;
    rac[t].fill = fill_serial;
    rac[t].addr = addr;
    rac[t].msg = msg;
    rac[t].victim_out = victim_out;
    rac[t].data_in = 1'b0;
    rac[t].data_due = cycle + urand(6, 60);
    rac[t].lost_race = 1'b0;
    rac[t].fill_done = 1'b0;
    rac[t].readers.delete();
    rac[t].serve.delete();
  endtask

  // RAC stand-in
  // the owner's response and the fill pass leave together once the victim is out, and the
  // merged readers follow from the line buffer
  function automatic core_rsp_op_e owner_response(input rac_t request, input bit single);
    if (request.msg == MSG_GETS)
      return (request.grant == GRANT_S || !single) ? RSP_DATAS : RSP_DATAE;
    return request.has_data ? RSP_DATAM : RSP_GRANTX;
  endfunction

  task automatic write_owner(input int t);
    pass_t pass = '0;
    int b = addr_bank(rac[t].addr);
    int key = set_key(rac[t].addr);
    int w = int'(rac[t].way);
    bit single = rac[t].readers.size() == 0;
    check(dir[key][w].busy, $sformatf("fill of entry %0d without a reserved way", t));
    pass.kind = PASS_FILL;
    pass.addr = rac[t].addr;
    pass.trk = trk_idx_t'(t);
    pass.rac = rac_idx_t'(t);
    pass.way = way_t'(w);
    pass.op = req[t].op;
    pass.has_data = rac[t].has_data;
    pass.grant = rac[t].grant;
    pass.cores[trk_core(t)] = 1'b1;
    foreach (rac[t].readers[i]) pass.cores[trk_core(rac[t].readers[i])] = 1'b1;
    tb_queue[b].push_front(pass);
    fill_reg[b] = 1'b1;
    grant_order.push_back(t);
    grants++;
    schedule_install(t, owner_response(rac[t], single), urand(1, 6));
    rac_served_d[t] <= 1'b1;
    rac_merge_closed_d[t] <= 1'b1;
    loaded[t] = rac[t];
    loaded[t].serve = rac[t].readers;
    loaded[t].serve_due = cycle + urand(1, 4);
    rac[t].active = 1'b0;
  endtask

  task automatic rac_step();
    for (int t = 0; t < NUM_TRK; t++) begin
      if (loaded[t].active) begin
        if (loaded[t].serve.size() > 0 && cycle >= loaded[t].serve_due) begin
          int r = loaded[t].serve.pop_front();
          grant_order.push_back(r);
          grants++;
          reader_serves++;
          schedule_install(r, RSP_DATAS, urand(1, 6));
          rac_served_d[r] <= 1'b1;
          loaded[t].serve_due = cycle + urand(1, 4);
        end
        if (loaded[t].fill_done && loaded[t].serve.size() == 0) loaded[t].active = 1'b0;
      end
      if (!rac[t].active) continue;

      // the home answers after any forward it sent for the line was served, and the RAC
      // sends a request only once the previous one of its entry is finished
      if (!rac[t].data_in && cycle >= rac[t].data_due && !fwd_busy(
              rac[t].addr
          ) && !loaded[t].active) begin
        rac[t].data_in = 1'b1;
        rac[t].data_at = cycle;
        rac[t].has_data = !(rac[t].msg == MSG_UPG && urand(0, 1) == 0 && !rac[t].lost_race &&
                            l1[trk_core(t)][pool_index(rac[t].addr)] == L1_S);
        rac[t].grant = (rac[t].msg != MSG_GETS) ? GRANT_M : (urand(0, 1) == 0) ? GRANT_S : GRANT_E;
        // a busy response buffer or fill register delays the owner's response now and then
        rac[t].write_due = cycle + ((urand(0, 3) == 0) ? urand(1, 12) : 0);
        rac_filling_d[t] <= 1'b1;
      end
      if (rac[t].data_in && rac[t].victim_out && cycle >= rac[t].write_due && !fill_reg[addr_bank(
              rac[t].addr
          )])
        write_owner(t);
    end
  endtask

  // the home sends no forward for a line while its transaction for this cluster is open
  function automatic bit home_open(input line_addr_t addr);
    for (int t = 0; t < NUM_TRK; t++) begin
      if (rac[t].active && rac[t].data_in && rac[t].addr == addr) return 1'b1;
      if (loaded[t].active && !loaded[t].fill_done && loaded[t].addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a lookup may name entry t as the holder of a line while the testbench has it held, or for a
  // few cycles after. A victim lock goes only when its release engine gets to it, and a waiter
  // that was handed the line holds it until its replay.
  function automatic bit holds(input int t, input line_addr_t addr);
    if ((lock[t].main || lock[t].wait_merge) && lock[t].addr == addr) return 1'b1;
    if (req[t].active && !req[t].granted && req[t].addr == addr) return 1'b1;
    if (lock[t].victim && lock[t].victim_addr == addr) return 1'b1;
    if (record[t].active && record[t].addr == addr) return 1'b1;
    if (victim_gone_addr[t] == addr && cycle - victim_gone_at[t] <= VICTIM_SLACK) return 1'b1;
    if (record_gone_addr[t] == addr && cycle - record_gone_at[t] <= RECORD_SLACK) return 1'b1;
    return 1'b0;
  endfunction

  // a release record counts as released in its hand-on cycle, so a lookup that misses it is
  // wrong only if the record is still there in the next cycle
  task automatic late(input int t, input string what);
    late_check_t x;
    x.t = t;
    x.addr = record[t].addr;
    x.what = what;
    late_checks.push_back(x);
  endtask

  task automatic judge_late_checks();
    foreach (late_checks[i]) begin
      if (record[late_checks[i].t].active && record[late_checks[i].t].addr == late_checks[i].addr)
        fail(late_checks[i].what);
      else handon_lookups++;
    end
    late_checks.delete();
  endtask

  // every way that a hold keeps is locked once the tracker has seen it, and no other way is
  // locked but a busy one or one released in the last cycles
  task automatic check_locked_ways(input line_addr_t addr, input logic [NUM_WAYS-1:0] locked);
    int key = set_key(addr);
    bit want[WAYS];
    int want_record[WAYS];
    bit may[WAYS];
    check((locked >> WAYS) == '0, $sformatf(
          "lookup of line %h reports ways %b locked outside the set", addr, locked));
    for (int v = 0; v < WAYS; v++) begin
      want[v] = 1'b0;
      want_record[v] = -1;
      may[v] = 1'b0;
    end
    for (int t = 0; t < NUM_TRK; t++) begin
      if (lock[t].main && set_key(lock[t].addr) == key) begin
        int w = find_way(lock[t].addr);
        if (w >= 0 && !dir[key][w].busy) begin
          may[w] = 1'b1;
          if (cycle - lock[t].way_since >= 3) want[w] = 1'b1;
        end
      end
      if (record[t].active && !record[t].fill_wait && set_key(record[t].addr) == key) begin
        int w = find_way(record[t].addr);
        if (w >= 0 && !dir[key][w].busy) begin
          may[w] = 1'b1;
          if (cycle - record[t].way_since >= 3) want_record[w] = t;
        end
      end
    end
    for (int v = 0; v < WAYS; v++) begin
      if (want[v])
        check(locked[v], $sformatf(
              "lookup of line %h leaves out way %0d, which holds locked line %h",
              addr,
              v,
              dir[key][v].addr
              ));
      else if (want_record[v] >= 0 && !locked[v])
        late(want_record[v], $sformatf(
             "lookup of line %h leaves out way %0d, which the release record of entry %0d keeps",
             addr,
             v,
             want_record[v]
             ));
      if (locked[v] && !may[v] && !dir[key][v].busy)
        check(cycle - way_freed[key][v] <= 3, $sformatf(
              "lookup of line %h reports way %0d locked, which no hold keeps", addr, v));
    end
  endtask

  task automatic decode_snpdone(input int b, input pass_t pass, output bank_evt_t e);
    int t = int'(pass.trk);
    int key = set_key(pass.addr);
    int w = find_way(pass.addr);
    check(lock[t].main && lock[t].addr == pass.addr, "snoop completion without the line lock");
    check(lock[t].pending == '0, $sformatf(
          "snoop completion of entry %0d while cores %b have not answered", t, lock[t].pending));
    check(pass.cores == lock[t].snooped, "snoop completion names the wrong cores");
    check(pass.has_data == lock[t].has_data && pass.dirty == lock[t].has_data,
          "snoop completion data flags differ from the responses");
    if (lock[t].has_data) begin
      check(pass.data == lock[t].data, $sformatf(
            "snoop completion of entry %0d carries the wrong line", t));
      check(pass.poison == lock[t].poison, $sformatf(
            "snoop completion of entry %0d carries poison %0d, the response had %0d",
            t,
            pass.poison,
            lock[t].poison
            ));
      data_completions++;
      if (pass.poison) poisoned_completions++;
    end else check(pass.data == '0, $sformatf(
          "snoop completion of entry %0d carries a line without a response with data", t));
    check(pass.op == req[t].op, "snoop completion carries the wrong request");
    snoops_done++;
    if (w >= 0) begin
      if (pass.has_data) dir[key][w].state = CL_M;
      if (pass.op == REQ_RDS) dir[key][w].excl = 1'b0;
      else begin
        dir[key][w].sharers &= ~pass.cores;
        dir[key][w].excl = 1'b0;
      end
    end
    decode_request(b, pass, 1'b1, e);
  endtask

  task automatic decode_evict(input pass_t pass, output bank_evt_t e);
    int t = int'(pass.trk);
    int key = set_key(pass.addr);
    int w = int'(pass.way);
    check(lock[t].victim && lock[t].victim_addr == pass.addr, "eviction of a line not locked");
    check(lock[t].pending == '0, "eviction before every back-invalidation was answered");
    check(pass.rac == rac_idx_t'(t), "eviction names the wrong RAC entry");
    check(pass.has_data == lock[t].has_data, "eviction data flag differs from the responses");
    if (lock[t].has_data) begin
      check(pass.data == lock[t].data, $sformatf("eviction of entry %0d carries the wrong line", t));
      check(pass.poison == lock[t].poison, $sformatf(
            "eviction of entry %0d carries poison %0d, the response had %0d",
            t,
            pass.poison,
            lock[t].poison
            ));
      data_completions++;
      if (pass.poison) poisoned_completions++;
    end else check(pass.data == '0, $sformatf(
          "eviction of entry %0d carries a line without a response with data", t));
    check(dir[key][w].addr == pass.addr, "eviction names the wrong way");
    if (dir[key][w].state == CL_M || pass.dirty) begin
      if (wbb.size() >= WBB_SIZE) begin
        e = new_event(EVT_RETRY, pass);
        e.msg_type = msg_type_e'(5'(PASS_EVICT));
        return;
      end
      begin
        wbb_t entry;
        entry.addr   = pass.addr;
        entry.retire = cycle + urand(10, 80);
        wbb.push_back(entry);
      end
    end
    dir[key][w].valid = 1'b0;
    dir[key][w].sharers = '0;
    dir[key][w].excl = 1'b0;
    e = new_event(EVT_EVICT_DONE, pass);
    e.way = pass.way;
    lock[t].victim = 1'b0;
    // the release engine picks the lock in the cycle after the event at the earliest, and it
    // holds the line until stage B, so lookups up to stage S still find it
    evict_step[t] = cycle;
    victim_kept_until[t] = cycle + 3;
    victim_gone_addr[t] = pass.addr;
    victim_gone_at[t] = cycle;
    way_freed[key][w] = cycle;
    evicts++;
  endtask

  // the RAC has sent the responses, so the fill only installs the line
  task automatic decode_fill(input pass_t pass, output bank_evt_t e);
    int t = int'(pass.trk);
    int key = set_key(pass.addr);
    int w = int'(pass.way);
    int f = loaded[t].fill;
    bit single = pass.cores == (core_vec_t'(1) << trk_core(t));
    grant_e grant = pass.grant;
    string other = other_hold(t, pass.addr, f);
    check(loaded[t].active && !loaded[t].fill_done && loaded[t].addr == pass.addr, $sformatf(
          "fill of entry %0d line %h that the RAC has not loaded", t, pass.addr));
    check(other == "", $sformatf(
          "fill of line %h for entry %0d while %s holds it", pass.addr, t, other));
    dir[key][w].valid = 1'b1;
    dir[key][w].busy = 1'b0;
    dir[key][w].addr = pass.addr;
    dir[key][w].state = (grant == GRANT_S) ? CL_S : (grant == GRANT_E) ? CL_E : CL_M;
    dir[key][w].sharers = pass.cores;
    dir[key][w].excl = single && grant != GRANT_S;
    e = new_event(EVT_FILL_DONE, pass);
    e.way = pass.way;

    // the owner and the readers not yet acknowledged now hold the line as granted
    if (lock[t].main && lock[t].fill == f) lock[t].way_since = cycle;
    foreach (loaded[t].readers[i]) begin
      int r = loaded[t].readers[i];
      if (lock[r].wait_merge && lock[r].fill == f) begin
        lock[r].wait_merge = 1'b0;
        lock[r].main = 1'b1;
        lock_since[r] = cycle;
        lock[r].way_since = cycle;
      end
    end
  endtask

  task automatic decode_fwd(input int b, input pass_t pass, output bank_evt_t e);
    int f = int'(pass.fwd);
    int key = set_key(pass.addr);
    int w = find_way(pass.addr);
    int other = fwd_lock(pass.addr);
    e = '0;
    e.kind = EVT_FWD_RESULT;
    e.addr = pass.addr;
    e.fwd = pass.fwd;
    if (pass.kind == PASS_FWDDONE) begin
      if (w >= 0) begin
        if (fwd[f].kind == MSG_FWDGETS) begin
          dir[key][w].state = CL_S;
          dir[key][w].excl  = 1'b0;
        end else begin
          dir[key][w].state = CL_I;
          dir[key][w].sharers = '0;
          dir[key][w].excl = 1'b0;
          if (!dir[key][w].busy) dir[key][w].valid = 1'b0;
        end
      end
      e.fwd_result = FWDR_DATA;
      fwd[f].phase = FWD_IDLE;
      return;
    end
    if (wbb_has(pass.addr)) begin
      e.fwd_result = FWDR_WBB;
      fwd[f].phase = FWD_IDLE;
      return;
    end
    if ((p2_hit[b] && !p2_remote[b]) || (other >= 0 && other != f)) begin
      e.fwd_result = FWDR_WAIT;
      if (p2_hit[b] && !p2_remote[b]) e.owner = p2_owner[b];
      else begin
        e.owner = trk_idx_t'(other);
        e.owner_is_fwd = 1'b1;
      end
      fwd[f].phase = FWD_WAIT;
      fwd_waits++;
      return;
    end
    if (w < 0 || dir[key][w].state == CL_I) begin
      e.fwd_result = FWDR_NOT_HELD;
      fwd[f].phase = FWD_IDLE;
      return;
    end
    if ((dir[key][w].state == CL_S) != (fwd[f].kind == MSG_INV)) begin
      e.fwd_result = FWDR_ILLEGAL;
      fwd[f].phase = FWD_IDLE;
      return;
    end
    if ((fwd[f].kind == MSG_FWDGETS && dir[key][w].excl && dir[key][w].sharers != '0) ||
        (fwd[f].kind != MSG_FWDGETS && dir[key][w].sharers != '0)) begin
      e.fwd_result = FWDR_RECALL;
      e.cores = dir[key][w].sharers;
      if (fwd[f].kind != MSG_FWDGETS) upgrades_lose(pass.addr);
      fwd[f].phase = FWD_RECALL;
      fwd[f].due   = cycle + urand(4, 30);
      return;
    end
    fwd[f].phase = FWD_IDLE;
    e.fwd_result = FWDR_DATA;
    if (fwd[f].kind != MSG_FWDGETS) upgrades_lose(pass.addr);
    if (fwd[f].kind == MSG_FWDGETS) dir[key][w].state = CL_S;
    else begin
      dir[key][w].state = CL_I;
      if (!dir[key][w].busy) dir[key][w].valid = 1'b0;
    end
  endtask

  // a recall acts on the L1 copies directly, the tracker never sees its snoops
  task automatic recall(input int f);
    int i = pool_index(fwd[f].addr);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (fwd[f].kind == MSG_FWDGETS) begin
        if (l1[c][i] != L1_I) l1[c][i] = L1_S;
      end else l1[c][i] = L1_I;
    end
  endtask

  task automatic decode(input int b, output bank_evt_t e, output bit valid);
    pass_t pass = p2[b];
    valid = 1'b1;
    e = '0;
    case (pass.kind)
      PASS_REQ: begin
        if (pass.replay) begin
          replays++;
          replay_count[pass.trk]++;
          check(
              req[pass.trk].active && pass.addr == req[pass.trk].addr &&
                    pass.op == req[pass.trk].op,
              "replay of a request the entry does not hold");
        end
        decode_request(b, pass, 1'b0, e);
        evt_log[pass.trk].push_back(e.kind);
        evt_owner_log[pass.trk].push_back(int'(e.owner));
      end
      PASS_SNPDONE: decode_snpdone(b, pass, e);
      PASS_EVICT: decode_evict(pass, e);
      PASS_FILL: decode_fill(pass, e);
      PASS_FWD, PASS_FWDDONE: decode_fwd(b, pass, e);
      default: valid = 1'b0;
    endcase
  endtask

  // a directed case can keep a fill in its bank's fill register, as a stalled P0 would
  function automatic bit fill_held(input int b);
    return hold_fill[b] && tb_queue[b].size() > 0 && tb_queue[b][0].kind == PASS_FILL;
  endfunction

  function automatic bit same_set(input line_addr_t a, input line_addr_t b);
    return set_key(a) == set_key(b);
  endfunction

  // core side: installs, responses and snoops
  task automatic install(input action_t a);
    int t = a.trk;
    int c = a.core;
    int i = pool_index(req[t].addr);
    for (int o = 0; o < NUM_CORES; o++) begin
      if (o == c) continue;
      if (a.rsp inside {RSP_DATAM, RSP_GRANTX, RSP_DATAE})
        check(l1[o][i] == L1_I, $sformatf(
              "core %0d installs line %h exclusive while core %0d holds it", c, req[t].addr, o));
      else
        check(!(l1[o][i] inside {L1_E, L1_M}), $sformatf(
              "core %0d installs line %h shared while core %0d owns it", c, req[t].addr, o));
    end
    if (a.rsp == RSP_GRANTX)
      check(l1[c][i] == L1_S, $sformatf(
            "GrantX to core %0d entry %0d line %h without its copy", c, t, req[t].addr));
    case (a.rsp)
      RSP_DATAS: l1[c][i] = L1_S;
      RSP_DATAE: l1[c][i] = L1_E;
      default: begin
        l1[c][i] = L1_M;
        l1_data[c][i] = rand_line();
      end
    endcase
    req[t].granted = 1'b1;
    if (follow_random && !follow_up[t] && urand(0, 3) == 0) plan_follow(t);
    begin
      srsp_line_t m = '0;
      m.core = core_t'(c);
      m.op   = SRSP_GRANTACK;
      m.id   = txn_id_t'(t);
      m.addr = req[t].addr;
      if (hold_ack[c]) schedule_srsp(c, m, 1 << 30);
      else schedule_srsp(c, m, urand(0, ack_delay_max));
    end
  endtask

  task automatic answer_snoop(input int c, input snoop_t s);
    int i = pool_index(s.addr);
    srsp_line_t m = '0;
    check(i >= 0, "snoop for a line outside the test");
    m.core = core_t'(c);
    m.tag  = s.tag;
    m.addr = s.addr;
    m.op   = SRSP_SNPACK;
    if (l1[c][i] == L1_M) begin
      m.op = SRSP_SNPACKDATA;
      m.data = l1_data[c][i];
      m.poison = (force_poison[c] != '0) ? force_poison[c] : (urand(0, 15) == 0) ? 2'b01 : 2'b00;
    end
    if (s.op == SNP_INV) l1[c][i] = L1_I;
    else if (l1[c][i] != L1_I) l1[c][i] = L1_S;
    schedule_srsp(c, m, hold_snoop[c] ? (1 << 30) : urand(0, snoop_delay_max));
  endtask

  function automatic bit grantack_due(input int t, input srsp_line_t m);
    return req[t].active && req[t].granted && !req[t].acked && m.addr == req[t].addr;
  endfunction

  // a GrantAck that the tracker takes from the intake register in the cycle that just ended
  function automatic bit grantack_leaving(input int t);
    int c = int'(trk_core(t));
    srsp_line_t m = intake[c].msg;
    return intake[c].valid && srsp_ready[c] && m.op == SRSP_GRANTACK &&
        int'({m.core, m.id}) == t && grantack_due(t, m);
  endfunction

  // a message enters the intake register; the core offers its next request on the ID with it
  task automatic srsp_arrived(input int c, input srsp_line_t m);
    if (m.op == SRSP_GRANTACK) begin
      int t = int'({m.core, m.id});
      if (follow_up[t] && grantack_due(t, m)) begin
        port_req_t p;
        p.t = t;
        p.op = follow_op[t];
        p.addr = follow_addr[t];
        p.follow = 1'b1;
        follow_up[t] = 1'b0;
        port_queue[c].push_back(p);
        port_pending[t] = 1'b1;
      end
    end
  endtask

  // a GrantAck taken from the intake register, as ingress sees it in the same cycle
  task automatic grantack_taken(input int c, input srsp_line_t m);
    int t = int'({m.core, m.id});
    if (!grantack_due(t, m)) begin
      if (req[t].active && !req[t].acked && !port_pending[t])
        check(alloc.busy[t], $sformatf("a GrantAck that entry %0d could not take freed it", t));
      return;
    end
    check(!record[t].active, $sformatf(
          "GrantAck of entry %0d taken while its release record holds line %h", t, record[t].addr));
    check((lock[t].main || lock[t].wait_merge) && lock[t].addr == m.addr, $sformatf(
          "GrantAck of entry %0d taken without a hold on line %h", t, m.addr));
    check(!alloc.busy[t] && !alloc.await_ack[t] && alloc.rel_main[t] && alloc.rel_addr[t] == m.addr,
          $sformatf(
          "entry %0d not shown to ingress as free with a release record of line %h %s",
          t,
          m.addr,
          "in the cycle its GrantAck was taken"
          ));
    record[t].active = 1'b1;
    record[t].addr = m.addr;
    record[t].fill = lock[t].fill;
    record[t].fill_wait = lock[t].fill != 0 && !fill_complete.exists(lock[t].fill);
    record[t].since = lock[t].main ? lock_since[t] : cycle;
    record[t].way_since = lock[t].main ? lock[t].way_since : cycle;
    record[t].acked_at = cycle;
    record[t].fill_at = cycle;
    if (record[t].fill_wait) early_acks++;
    req[t].acked = 1'b1;
    lock[t].main = 1'b0;
    lock[t].wait_merge = 1'b0;
    take_step[t] = cycle;
    take_line[t] = m.addr;
    if (port_queue[c].size() > 0 && port_queue[c][0].follow && port_queue[c][0].t == t) begin
      follow_check[t] = cycle + 1;
      follow_line[t]  = port_queue[c][0].addr;
    end
  endtask

  // a snoop response checked from the intake register
  task automatic snoop_checked(input int c, input srsp_line_t m, output bit wrote);
    int t = int'(m.tag[TRK_W-1:0]);
    line_addr_t target = lock[t].victim ? lock[t].victim_addr : lock[t].addr;
    wrote = 1'b0;
    if (!m.tag[SNP_TAG_FWD_BIT] && lock[t].pending[c] && m.addr == target) begin
      lock[t].pending[c] = 1'b0;
      count_step[t] = cycle;
      if (m.op == SRSP_SNPACKDATA) begin
        lock[t].has_data = 1'b1;
        lock[t].data = m.data;
        lock[t].poison = |m.poison;
        wrote = 1'b1;
      end
    end else if (!m.tag[SNP_TAG_FWD_BIT]) reported_step[t] = cycle;
  endtask

  task automatic srsp_waits(input int c);
    srsp_line_t m = intake[c].msg;
    if (m.op == SRSP_GRANTACK) begin
      int t = int'({m.core, m.id});
      if (grantack_due(t, m)) begin
        check(alloc.busy[t] && alloc.await_ack[t], $sformatf(
              "entry %0d shown free while its GrantAck waits in the intake register", t));
        if (!intake[c].waited) grantack_waits++;
      end
    end else begin
      // one check a cycle, round-robin over the cores
      check(cycle - intake[c].since < NUM_CORES, $sformatf(
            "snoop response of core %0d unchecked for %0d cycles in the intake register",
            c,
            cycle - intake[c].since
            ));
      if (!intake[c].waited && m.op == SRSP_SNPACKDATA) data_waits++;
    end
    intake[c].waited = 1'b1;
  endtask

  // the intake register of each core, one cycle behind the handshake
  task automatic srsp_intake();
    int checked = 0;
    int writes = 0;
    int write_trk = -1;
    int write_core = -1;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!intake[c].valid)
        check(srsp_ready[c], $sformatf("SRSP intake register of core %0d empty and not ready", c));
      else if (srsp_ready[c]) begin
        srsp_line_t m = intake[c].msg;
        intake[c].valid = 1'b0;
        if (m.op == SRSP_GRANTACK) grantack_taken(c, m);
        else begin
          bit wrote;
          checked++;
          snoop_checked(c, m, wrote);
          if (wrote) begin
            writes++;
            write_trk  = int'(m.tag[TRK_W-1:0]);
            write_core = c;
          end
        end
      end else srsp_waits(c);
      if (srsp_valid_d[c] && srsp_ready[c]) begin
        intake[c].valid = 1'b1;
        intake[c].msg = srsp_queue[c].pop_front();
        intake[c].since = cycle;
        intake[c].waited = 1'b0;
        srsp_arrived(c, intake[c].msg);
      end
    end
    check(checked <= 1, $sformatf("%0d snoop responses checked in one cycle", checked));
    if (snp_data.wr_valid)
      check(writes == 1 && int'(snp_data.wr_entry) == write_trk &&
                int'(snp_data.wr_core) == write_core, $sformatf(
            "snoop data write of core %0d into entry %0d, %s core %0d entry %0d",
            snp_data.wr_core,
            snp_data.wr_entry,
            writes == 1 ? "the response with data that counted was from" : "no such response:",
            write_core,
            write_trk
            ));
    else
      check(writes == 0, $sformatf(
            "snoop response with data of core %0d counted for entry %0d without a write",
            write_core,
            write_trk
            ));
  endtask

  // a completion line is read only after the last response of its entry has counted
  task automatic check_snoop_reads();
    if (snp_data.rd_valid) begin
      int t = int'(snp_data.rd_entry);
      check(lock[t].pending == '0, $sformatf(
            "line of entry %0d read for its completion while cores %b have not answered",
            t,
            lock[t].pending
            ));
    end
  endtask

  task automatic start_request(input int t, input core_req_op_e op, input line_addr_t addr);
    req[t].active = 1'b1;
    req[t].op = op;
    req[t].addr = addr;
    req[t].issued = cycle;
    req[t].granted = 1'b0;
    req[t].acked = 1'b0;
    lock[t].main = 1'b0;
    lock[t].victim = 1'b0;
    lock[t].wait_merge = 1'b0;
    lock[t].fill = 0;
    lock[t].pending = '0;
    lock[t].snooped = '0;
    lock[t].has_data = 1'b0;
    evt_log[t].delete();
    evt_owner_log[t].delete();
    lookup_log[t].delete();
    lookup_hit_log[t].delete();
    decoy_seen[t] = 1'b0;
  endtask

  task automatic issue(input int c, input int id, input core_req_op_e op, input line_addr_t addr);
    int t = entry(c, id);
    port_req_t p;
    check(!req[t].active && !port_pending[t], "testbench reused an active ID");
    start_request(t, op, addr);
    p.t = t;
    p.op = op;
    p.addr = addr;
    p.follow = 1'b0;
    port_queue[c].push_back(p);
    port_pending[t] = 1'b1;
  endtask

  // ingress port register of each core, checked against the entry's status in the same cycle.
  // A request waits there while its entry awaits a GrantAck or while the entry's release record
  // holds the request's line.
  task automatic drive_ingress();
    logic [NUM_CORES-1:0] valid;
    core_req_t [NUM_CORES-1:0] request;
    valid   = '0;
    request = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      port_alloc[c] = 1'b0;
      if (rst_n && reset_left == 0 && port_queue[c].size() > 0) begin
        port_req_t p = port_queue[c][0];
        if (alloc.busy[p.t])
          check(alloc.await_ack[p.t], $sformatf(
                "request on entry %0d finds it busy and not awaiting a GrantAck", p.t));
        else if (!(alloc.rel_main[p.t] && alloc.rel_addr[p.t] == p.addr)) begin
          port_alloc[c] = 1'b1;
          valid[c] = 1'b1;
          request[c] = '{core: core_t'(c), id: txn_id_t'(p.t), op: p.op, addr: p.addr};
        end
      end
    end
    alloc.valid <= valid;
    alloc.req <= request;
  endtask

  // requests handed over in the cycle that just ended go to their bank
  task automatic allocations();
    for (int c = 0; c < NUM_CORES; c++) begin
      port_req_t p;
      pass_t pass = '0;
      if (!port_alloc[c]) continue;
      p = port_queue[c].pop_front();
      if (p.follow) begin
        check(!req[p.t].active || req[p.t].acked, $sformatf(
              "next request on entry %0d accepted before its GrantAck was taken", p.t));
        start_request(p.t, p.op, p.addr);
      end
      port_pending[p.t] = 1'b0;
      alloc_step[p.t] = cycle;
      pass.kind = PASS_REQ;
      pass.addr = p.addr;
      pass.trk = trk_idx_t'(p.t);
      pass.op = p.op;
      pass.rac = rac_idx_t'(p.t);
      tb_queue[addr_bank(p.addr)].push_back(pass);
    end
  endtask

  // a bank does not take a replay of a core whose response buffer is full
  function automatic bit replay_refused(input pass_t pass);
    core_t core = trk_core(int'(pass.trk));
    return rsp_full_d[core] || refuse_replay[core];
  endfunction

  // nor a snoop completion of such a core, which needs a response line too
  function automatic bit done_refused(input pass_t pass);
    core_t core = trk_core(int'(pass.trk));
    return pass.kind == PASS_SNPDONE && (rsp_full_d[core] || refuse_done[core]);
  endfunction

  // P0 picks among the passes offered in this cycle and shows the one entering P1 at the next
  // edge to the tracker's copy
  task automatic drive_p1();
    for (int b = 0; b < NUM_BANKS; b++) begin
      pass_t cand = '0;
      bit have = 1'b0;
      line_addr_t shown;

      // completions, then testbench passes, then replays
      sel[b] = 0;
      if (p1_open[b] && (!p1_valid[b] || eager_sel || urand(0, 3) != 0)) begin
        if (done_valid[b] && urand(0, 1) == 0 && !done_refused(done_pass[b])) sel[b] = 1;
        else if (tb_queue[b].size() > 0 && tb_queue[b][0].kind != PASS_REQ && !fill_held(b))
          sel[b] = 3;
        else if (done_valid[b] && !done_refused(done_pass[b])) sel[b] = 1;
        else if (replay_valid[b] && urand(0, 2) != 0 && !replay_refused(replay_pass[b])) sel[b] = 2;
        else if (tb_queue[b].size() > 0 && !fill_held(b)) sel[b] = 3;
      end
      done_ready_n[b]   <= sel[b] == 1;
      replay_ready_n[b] <= sel[b] == 2;

      if (sel[b] == 1 && done_valid[b]) begin
        cand = done_pass[b];
        have = 1'b1;
      end else if (sel[b] == 2 && replay_valid[b]) begin
        cand = replay_pass[b];
        have = 1'b1;
      end else if (sel[b] == 3 && tb_queue[b].size() > 0) begin
        cand = tb_queue[b][0];
        have = 1'b1;
      end
      shown_valid[b] = have;
      shown_pass[b] = cand;
      // with nothing going in, p1_next_addr shows a waiting pass or any line
      if (have) shown = cand.addr;
      else if (done_valid[b]) shown = done_pass[b].addr;
      else if (replay_valid[b]) shown = replay_pass[b].addr;
      else if (tb_queue[b].size() > 0) shown = tb_queue[b][0].addr;
      else shown = pool[urand(0, pool_size - 1)];
      if (!p1_open[b] && p1_valid[b] && shown != p1[b].addr) begin
        decoys++;
        if (p1[b].kind == PASS_REQ) decoy_seen[p1[b].trk] = 1'b1;
      end
      p1_load_n[b] <= p1_open[b] && have;
      p1_next_valid_n[b] <= p1_open[b] ? have : 1'b1;
      p1_next_addr_n[b] <= shown;
    end
  endtask

  function automatic bit id_free(input int c, input int id);
    int t = c * (1 << TXN_ID_W) + id;
    return !req[t].active && !port_pending[t] && !alloc.busy[t] && !alloc.await_ack[t];
  endfunction

  // a core has at most one request per line, counting one it will offer with a GrantAck
  function automatic bit line_busy(input int c, input line_addr_t addr);
    for (int k = 0; k < (1 << TXN_ID_W); k++) begin
      int t = c * (1 << TXN_ID_W) + k;
      if (req[t].active && req[t].addr == addr) return 1'b1;
      if (follow_up[t] && follow_addr[t] == addr) return 1'b1;
    end
    for (int i = 0; i < port_queue[c].size(); i++) if (port_queue[c][i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // the core offers its next request on the ID together with the GrantAck
  task automatic plan_follow(input int t);
    int c = int'(trk_core(t));
    int i = urand(0, pool_size - 1);
    bit other = 1'b0;
    for (int k = 0; k < (1 << TXN_ID_W); k++) begin
      int u = c * (1 << TXN_ID_W) + k;
      if (u != t && req[u].active && req[u].addr == pool[i]) other = 1'b1;
      if (u != t && follow_up[u] && follow_addr[u] == pool[i]) other = 1'b1;
    end
    for (int j = 0; j < port_queue[c].size(); j++) if (port_queue[c][j].addr == pool[i]) other = 1'b1;
    if (other) return;
    case (l1[c][i])
      L1_I: follow_op[t] = (urand(0, 1) == 0) ? REQ_RDS : REQ_RDX;
      L1_S: follow_op[t] = REQ_UPG;
      default: return;
    endcase
    follow_up[t]   = 1'b1;
    follow_addr[t] = pool[i];
  endtask

  // random traffic
  task automatic random_issue();
    for (int c = 0; c < NUM_CORES; c++) begin
      int id = urand(0, (1 << TXN_ID_W) - 1);
      int i = urand(0, pool_size - 1);
      core_req_op_e op;
      if (urand(0, 99) >= 12 || !id_free(c, id)) continue;
      // one request per line and core, as an L1 with one miss per line
      if (line_busy(c, pool[i])) continue;
      case (l1[c][i])
        L1_I: op = (urand(0, 1) == 0) ? REQ_RDS : REQ_RDX;
        L1_S: op = REQ_UPG;
        default: continue;
      endcase
      issue(c, id, op, pool[i]);
    end
  endtask

  task automatic random_forward();
    for (int f = 0; f < NUM_FWD; f++) begin
      pass_t pass = '0;
      int i;
      int key;
      int w;
      if (fwd[f].phase != FWD_IDLE || urand(0, 999) >= 4) continue;
      i = urand(0, pool_size - 1);
      if (home_open(pool[i])) continue;
      key = set_key(pool[i]);
      w = find_way(pool[i]);
      fwd[f].addr = pool[i];
      if (w >= 0 && dir[key][w].state == CL_S) fwd[f].kind = MSG_INV;
      else fwd[f].kind = (urand(0, 1) == 0) ? MSG_FWDGETS : MSG_FWDGETX;
      fwd[f].phase = FWD_QUEUED;
      pass.kind = PASS_FWD;
      pass.addr = pool[i];
      pass.fwd = fwd_idx_t'(f);
      pass.fwd_type = fwd[f].kind;
      tb_queue[addr_bank(pool[i])].push_back(pass);
    end
  endtask

  task automatic random_garbage();
    int c = urand(0, NUM_CORES - 1);
    srsp_line_t m = '0;
    line_addr_t bogus = line_addr_t'(40'hF_0000_0000) | line_addr_t'(urand(0, 4095));
    if (urand(0, 999) >= 3) return;
    m.core = core_t'(c);
    m.addr = bogus;
    case (urand(
        0, 2
    ))
      0: begin
        m.op  = SRSP_SNPACK;
        m.tag = snp_tag_t'(urand(0, NUM_TRK - 1));
        expect_error(SYN_SNP_NOT_PENDING, c, bogus);
      end
      1: begin
        m.op   = SRSP_SNPACKDATA;
        m.tag  = snp_tag_t'(urand(0, NUM_TRK - 1));
        m.data = rand_line();
        expect_error(SYN_SNP_NOT_PENDING, c, bogus);
      end
      default: begin
        m.op = SRSP_GRANTACK;
        m.id = txn_id_t'(urand(0, 7));
        expect_error(SYN_GRANTACK_NONE, c, bogus);
      end
    endcase
    srsp_queue[c].push_back(m);
  endtask

  task automatic random_drop();
    for (int c = 0; c < NUM_CORES; c++) begin
      int i = urand(0, pool_size - 1);
      if (urand(0, 999) < 5 && !line_busy(c, pool[i]) && l1[c][i] inside {L1_S, L1_E})
        l1[c][i] = L1_I;
    end
  endtask

  // a release record starts in the cycle after its GrantAck and ends when the release engine
  // hands its line on, never while it waits for its fill
  task automatic follow_records();
    for (int t = 0; t < NUM_TRK; t++) begin
      // in the cycle a GrantAck is taken, ingress already sees its new record
      bit taking = grantack_leaving(t);
      if (!record[t].active) begin
        if (!taking)
          check(!alloc.rel_main[t], $sformatf(
                "entry %0d shows a release record without a GrantAck", t));
        continue;
      end
      if (cycle == record[t].acked_at + 1)
        check(alloc.rel_main[t], $sformatf(
              "the GrantAck of entry %0d left no release record on line %h", t, record[t].addr));
      if (!alloc.rel_main[t] || taking) begin
        int key = set_key(record[t].addr);
        int w = find_way(record[t].addr);
        check(!record[t].fill_wait, $sformatf(
              "release record of entry %0d handed line %h on before its fill", t, record[t].addr));
        if (w >= 0) way_freed[key][w] = cycle;
        record[t].active = 1'b0;
        record_gone_addr[t] = record[t].addr;
        record_gone_at[t] = cycle;
        continue;
      end
      check(
          alloc.rel_addr[t] == record[t].addr, $sformatf(
          "release record of entry %0d holds line %h, not %h", t, alloc.rel_addr[t], record[t].addr
          ));
      if (!record[t].fill_wait)
        check(cycle - record[t].fill_at < RELEASE_BOUND, $sformatf(
              "release record of entry %0d on line %h not handed on after %0d cycles",
              t,
              record[t].addr,
              RELEASE_BOUND
              ));
    end
  endtask

  // events as the RAC sees them, with its status signals a cycle later
  task automatic rac_events();
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_evt_t e = evt_d[b];
      int t = int'(e.trk);
      if (!evt_valid_d[b]) continue;
      case (e.kind)
        EVT_MISS: begin
          rac_filling_d[t] <= 1'b0;
          rac_served_d[t] <= 1'b0;
          rac_merge_closed_d[t] <= 1'b0;
        end
        EVT_MERGE: begin
          int owner = int'(e.owner);
          rac_served_d[t] <= 1'b0;
          if (wake.rac_merge_closed[owner]) begin
            lock[t].wait_merge = 1'b0;
            lock[t].fill = 0;
            merges_refused++;
          end else begin
            check(rac[owner].active && rac[owner].fill == lock[t].fill, $sformatf(
                  "merge of entry %0d taken after the response of owner %0d", t, owner));
            rac[owner].readers.push_back(t);
            merges++;
          end
        end
        EVT_EVICT_DONE: rac[int'(e.rac)].victim_out = 1'b1;
        EVT_FILL_DONE: begin
          int r = int'(e.rac);
          int f = loaded[r].fill;
          rac_filling_d[r] <= 1'b0;
          check(loaded[r].active && !loaded[r].fill_done && loaded[r].addr == e.addr, $sformatf(
                "EVT_FILL_DONE of RAC entry %0d line %h without its fill", r, e.addr));
          loaded[r].fill_done = 1'b1;
          fill_complete[f] = 1'b1;
          if (r == aim_fill) watch_fill_at = cycle;
          for (int u = 0; u < NUM_TRK; u++) begin
            if (record[u].active && record[u].fill_wait && record[u].fill == f) begin
              record[u].fill_wait = 1'b0;
              record[u].fill_at   = cycle;
              record[u].way_since = cycle;
            end
          end
        end
        default: ;
      endcase
    end
  endtask

  // one clock edge of every model
  task automatic step();
    if (!after_reset) check_steady();
    after_reset = 1'b0;
    // a core's buffer fills for a few cycles now and then, as its port drains
    if (full_random) begin
      core_vec_t full = rsp_full_d;
      for (int c = 0; c < NUM_CORES; c++) if (urand(0, 3) == 0) full[c] = 1'b0;
      if (urand(0, 19) == 0) full[urand(0, NUM_CORES - 1)] = 1'b1;
      rsp_full_d <= full;
    end
    follow_records();
    judge_late_checks();
    rac_events();
    check_snoop_reads();
    srsp_intake();

    // snoops taken at this edge
    for (int c = 0; c < NUM_CORES; c++) begin
      if (snp_valid[c] && snp_ready_d[c]) answer_snoop(c, snp_msg[c]);
    end
    if (err.valid) begin
      int found = -1;
      errors_seen++;
      foreach (err_expect[i]) begin
        if (found < 0 && err_expect[i].syndrome == err.rec.syndrome &&
            err_expect[i].core == err.rec.core && err_expect[i].addr == err.rec.addr)
          found = i;
      end
      check(found >= 0, $sformatf(
            "unexpected error report %s core %0d line %h",
            err.rec.syndrome.name(),
            err.rec.core,
            err.rec.addr
            ));
      check(err.rec.source == ERR_SRC_TRACKER, "error report from the wrong source");
      err_expect.delete(found);
    end
    for (int f = 0; f < NUM_FWD; f++) begin
      if (wake.fwd_wake[f]) begin
        pass_t pass = '0;
        check(fwd[f].phase == FWD_WAIT, $sformatf("forward %0d woken while not waiting", f));
        fwd_wakes++;
        wake_order.push_back(NUM_TRK + f);
        fwd[f].phase = FWD_QUEUED;
        pass.kind = PASS_FWD;
        pass.addr = fwd[f].addr;
        pass.fwd = fwd_idx_t'(f);
        pass.fwd_type = fwd[f].kind;
        tb_queue[addr_bank(fwd[f].addr)].push_back(pass);
      end
    end

    allocations();

    // scheduled actions
    for (int k = 0; k < actions.size(); k++) begin
      if (actions[k].due <= cycle) begin
        action_t a = actions[k];
        actions.delete(k);
        k--;
        if (a.kind == ACT_INSTALL) install(a);
        else srsp_queue[a.core].push_back(a.msg);
      end
    end

    // bank stand-ins
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_evt_t e;
      bit e_valid = 1'b0;
      bit p1_advance;
      pass_t entering;
      bit enter = 1'b0;

      // P2 decides, the event is seen a cycle later
      if (p2_valid[b]) decode(b, e, e_valid);
      if (trace && e_valid)
        $display(
            "tb: %0d bank %0d %s trk %0d line %h owner %0d hit %0d pass %s fwd %0d %s",
            cycle,
            b,
            e.kind.name(),
            e.trk,
            e.addr,
            e.owner,
            p2_hit[b],
            p2[b].kind.name(),
            e.fwd,
            e.fwd_result.name()
        );
      evt_valid_d[b] <= e_valid;
      evt_d[b] <= e;
      if (e_valid && e.kind == EVT_MISS && set_key(e.addr) == watch_key) begin
        miss_note_t note;
        note.looked = cycle - 1;
        note.t = int'(e.trk);
        note.way = e.way;
        note.victim = e.victim_valid;
        note.victim_addr = e.victim_addr;
        watch_misses.push_back(note);
      end

      // P1 holds while an older pass of its set is in P2, P3 or P4
      p1_advance = p1_valid[b] && !set_busy(b, p1[b].addr);
      p4_valid[b] = p3_valid[b];
      p4_addr[b] = p3_addr[b];
      p3_valid[b] = p2_valid[b];
      p3_addr[b] = p2[b].addr;
      p2_valid[b] = p1_advance;
      if (p1_advance) begin
        p2[b] = p1[b];
        p2_hit[b] = lk_hit[b];
        p2_owner[b] = lk_owner[b];
        p2_remote[b] = lk_remote[b];
        p2_mergeable[b] = lk_mergeable[b];
        p2_locked[b] = lk_locked[b];
        check_lookup(b);
      end

      // a completion is chosen after the cycle its last response counted, and offered after that
      if (done_valid[b] && (done_pass[b].kind == PASS_SNPDONE || done_pass[b].kind == PASS_EVICT))
        check(cycle > count_step[done_pass[b].trk] + 1, $sformatf(
              "completion pass of entry %0d offered in the cycle its last snoop response counted",
              done_pass[b].trk
              ));

      // P0 takes the source picked for this cycle
      if (sel[b] == 1 && done_valid[b]) begin
        entering = done_pass[b];
        enter = 1'b1;
      end else if (sel[b] == 2 && replay_valid[b]) begin
        entering = replay_pass[b];
        enter = 1'b1;
      end else if (sel[b] == 3 && tb_queue[b].size() > 0) begin
        entering = tb_queue[b].pop_front();
        enter = 1'b1;
        if (entering.kind == PASS_FILL) fill_reg[b] = 1'b0;
      end
      check(enter == shown_valid[b] && (!enter || (entering.kind == shown_pass[b].kind &&
            entering.addr == shown_pass[b].addr && entering.trk == shown_pass[b].trk)), $sformatf(
            "bank %0d took a pass into P1 other than the one it showed on p1_next_addr", b));
      if (!p1_valid[b] || p1_advance) begin
        p1_valid[b] = enter;
        if (enter) p1[b] = entering;
      end else begin
        check(!enter, "bank stand-in took a pass while P1 was held");
      end
      lk_valid_d[b] <= p1_valid[b];
      lk_addr_d[b]  <= p1[b].addr;

      // a pass is taken only when P1 is free or moving on next cycle
      p1_open[b] = !(p1_valid[b] && set_busy(b, p1[b].addr));
      if (aim_fill >= 0 && aim_step < 0 && b == aim_bank && p1_valid[b] && p1_open[b] &&
          p1[b].kind == PASS_FILL && int'(p1[b].rac) == aim_fill)
        aim_step = cycle;
      if (reset_lookup >= 0 && p1_valid[b] && p1[b].kind == PASS_REQ &&
          int'(p1[b].trk) == reset_lookup) begin
        reset_request = 1'b1;
        reset_bank = b;
        reset_line = p1[b].addr;
        reset_lookup = -1;
      end
    end

    aimed_actions();
    rac_step();

    // forward stand-in: recalls finish on their own
    for (int f = 0; f < NUM_FWD; f++) begin
      if (fwd[f].phase == FWD_RECALL && cycle >= fwd[f].due) begin
        pass_t pass = '0;
        recall(f);
        pass.kind = PASS_FWDDONE;
        pass.addr = fwd[f].addr;
        pass.fwd = fwd_idx_t'(f);
        pass.fwd_type = fwd[f].kind;
        tb_queue[addr_bank(fwd[f].addr)].push_front(pass);
        fwd[f].phase = FWD_DONE_QUEUED;
      end
    end

    // write-back buffer stand-in
    wbb_retire_d <= 1'b0;
    for (int i = 0; i < wbb.size(); i++) begin
      if (cycle >= wbb[i].retire) begin
        wbb_retire_d <= 1'b1;
        wbb_retire_addr_d <= wbb[i].addr;
        wbb.delete(i);
        break;
      end
    end

    // cores: requests, responses, snoop backpressure
    if (issue_random) random_issue();
    if (fwd_random) random_forward();
    if (garbage_random) random_garbage();
    if (drop_random) random_drop();
    for (int c = 0; c < NUM_CORES; c++) begin
      srsp_valid_d[c] <= srsp_queue[c].size() > 0;
      if (srsp_queue[c].size() > 0) srsp_d[c] <= srsp_queue[c][0];
      snp_ready_d[c] <= urand(0, 3) != 0;
    end

    // every request is granted within the bound, and its entry idles once acknowledged
    for (int t = 0; t < NUM_TRK; t++) begin
      if (req[t].active && !req[t].granted)
        check(cycle - req[t].issued < GRANT_BOUND, $sformatf(
              "entry %0d (%s line %h) not granted after %0d cycles",
              t,
              req[t].op.name(),
              req[t].addr,
              GRANT_BOUND
              ));
      if (req[t].active && req[t].acked && !alloc.busy[t]) req[t].active = 1'b0;
      if (alloc_step[t] == cycle - 1)
        check(alloc.busy[t], $sformatf(
              "entry %0d not busy in the cycle after its request was accepted", t));
      // a request offered with the GrantAck is accepted in the cycle the GrantAck is taken,
      // and the entry keeps the finished request's line in its release record
      if (follow_check[t] == cycle) begin
        if (alloc.busy[t]) begin
          check(alloc.rel_main[t] && alloc.rel_addr[t] == take_line[t], $sformatf(
                "entry %0d took its next request and lost the release record of line %h",
                t,
                take_line[t]
                ));
          follows_taken++;
        end else if (alloc.rel_main[t] && alloc.rel_addr[t] == follow_line[t]) follows_held++;
        else fail($sformatf("request on entry %0d not taken in the cycle its GrantAck was", t));
        follow_check[t] = -1;
      end
    end
  endtask

  function automatic bit set_busy(input int b, input line_addr_t addr);
    return (p2_valid[b] && same_set(p2[b].addr, addr)) || (p3_valid[b] && same_set(p3_addr[b], addr
        )) || (p4_valid[b] && same_set(p4_addr[b], addr));
  endfunction

  // the lookup answers of the pass leaving P1
  task automatic check_lookup(input int b);
    line_addr_t addr = p1[b].addr;
    if (lk_mergeable[b]) check(lk_remote[b] && lk_hit[b], "mergeable without a remote lock");
    if (lk_hit[b])
      check(holds(int'(lk_owner[b]), addr), $sformatf(
            "lookup of line %h names entry %0d, which holds no lock on it", addr, lk_owner[b]));
    if (p1[b].kind == PASS_REQ) begin
      if (!p1[b].replay)
        check(!(lk_hit[b] && lk_owner[b] == p1[b].trk), $sformatf(
              "request of entry %0d finds its own entry holding line %h", p1[b].trk, addr));
      lookup_log[p1[b].trk].push_back(cycle);
      lookup_hit_log[p1[b].trk].push_back(lk_hit[b]);
    end
    for (int t = 0; t < NUM_TRK; t++) begin
      if (((lock[t].main && lock[t].addr == addr) || (lock[t].victim && lock[t].victim_addr == addr
          )) && cycle - lock_since[t] >= 3)
        check(lk_hit[b], $sformatf("lookup of line %h misses the lock of entry %0d", addr, t));
      if (victim_gone_addr[t] == addr && cycle <= victim_kept_until[t])
        check(lk_hit[b], $sformatf(
              "lookup of line %h misses the victim lock of entry %0d before stage B", addr, t));
      if (record[t].active && record[t].addr == addr && cycle - record[t].since >= 3 && !lk_hit[b])
        late(t, $sformatf("lookup of line %h misses the release record of entry %0d", addr, t));
    end
    check_locked_ways(addr, lk_locked[b]);
    if (set_key(addr) == watch_key) begin
      lookup_note_t note;
      note.at = cycle;
      note.addr = addr;
      note.hit = lk_hit[b];
      note.owner = lk_owner[b];
      note.remote = lk_remote[b];
      note.mergeable = lk_mergeable[b];
      note.locked = lk_locked[b];
      watch_lookups.push_back(note);
    end
  endtask

  // every output of the tracker and the buffer comes from registers, so none may move after the
  // inputs change at the falling edge
  function automatic logic [SNP_CTL_W-1:0] snp_ctl_word();
    return {
      snp_data.wr_valid,
      snp_data.wr_entry,
      snp_data.wr_core,
      snp_data.rd_valid,
      snp_data.rd_entry,
      snp_data.load_valid,
      snp_data.load_bank,
      snp_data.load_data
    };
  endfunction

  task automatic sample_outputs();
    for (int b = 0; b < NUM_BANKS; b++) begin
      done_valid_f[b] = done_valid[b];
      done_pass_f[b] = done_pass[b];
      replay_valid_f[b] = replay_valid[b];
      replay_pass_f[b] = replay_pass[b];
      lk_hit_f[b] = lk_hit[b];
      lk_owner_f[b] = lk_owner[b];
      lk_remote_f[b] = lk_remote[b];
      lk_mergeable_f[b] = lk_mergeable[b];
      lk_locked_f[b] = lk_locked[b];
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      snp_valid_f[c] = snp_valid[c];
      snp_msg_f[c] = snp_msg[c];
      srsp_ready_f[c] = srsp_ready[c];
    end
    busy_f = alloc.busy;
    await_f = alloc.await_ack;
    rel_main_f = alloc.rel_main;
    rel_addr_f = alloc.rel_addr;
    fwd_wake_f = wake.fwd_wake;
    err_valid_f = err.valid;
    err_rec_f = err.rec;
    snp_ctl_f = snp_ctl_word();
  endtask

  task automatic check_steady();
    string moved = "";
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (done_valid_f[b] !== done_valid[b] || done_pass_f[b] !== done_pass[b])
        moved = {moved, $sformatf(" done[%0d]", b)};
      if (replay_valid_f[b] !== replay_valid[b] || replay_pass_f[b] !== replay_pass[b])
        moved = {moved, $sformatf(" replay[%0d]", b)};
      if (lk_hit_f[b] !== lk_hit[b] || lk_owner_f[b] !== lk_owner[b] ||
          lk_remote_f[b] !== lk_remote[b] || lk_mergeable_f[b] !== lk_mergeable[b] ||
          lk_locked_f[b] !== lk_locked[b])
        moved = {moved, $sformatf(" lookup[%0d]", b)};
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if (snp_valid_f[c] !== snp_valid[c] || snp_msg_f[c] !== snp_msg[c])
        moved = {moved, $sformatf(" snp[%0d]", c)};
      if (srsp_ready_f[c] !== srsp_ready[c]) moved = {moved, $sformatf(" srsp[%0d].ready", c)};
    end
    if (busy_f !== alloc.busy || await_f !== alloc.await_ack || rel_main_f !== alloc.rel_main ||
        rel_addr_f !== alloc.rel_addr)
      moved = {moved, " alloc"};
    if (fwd_wake_f !== wake.fwd_wake) moved = {moved, " fwd_wake"};
    if (err_valid_f !== err.valid || (err.valid && err_rec_f !== err.rec)) moved = {moved, " err"};
    if (snp_ctl_f !== snp_ctl_word()) moved = {moved, " snp_data"};
    check(moved == "", $sformatf(
          "outputs changed after the inputs did in the cycle before %0d:%s", cycle, moved));
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      step();
      cycle++;
    end else if (reset_left > 0 || reset_edges > 0) check_reset_quiet();
  end

  // from the second edge of a reset every entry is idle and nothing is offered
  task automatic check_reset_quiet();
    reset_edges++;
    if (reset_edges < 2) return;
    reset_quiet_checks++;
    check(alloc.busy == '0 && alloc.await_ack == '0 && alloc.rel_main == '0, $sformatf(
          "entries busy %h, awaiting %h, with records %h during a reset",
          alloc.busy,
          alloc.await_ack,
          alloc.rel_main
          ));
    check(done_valid == '0 && replay_valid == '0 && snp_valid == '0,
          "a pass or snoop offered during a reset");
    for (int b = 0; b < NUM_BANKS; b++)
      check(!lk_hit[b] && lk_locked[b] == '0, $sformatf(
            "lookup of bank %0d reports a hold during a reset", b));
  endtask

  // every model back to its state after a reset
  task automatic reset_model();
    check(err_expect.size() == 0, "a reset came while error reports were still expected");
    actions.delete();
    late_checks.delete();
    wbb.delete();
    fill_complete.delete();
    for (int c = 0; c < NUM_CORES; c++) begin
      srsp_queue[c].delete();
      port_queue[c].delete();
      intake[c].valid = 1'b0;
      port_alloc[c] = 1'b0;
      hold_ack[c] = 1'b0;
      refuse_replay[c] = 1'b0;
      refuse_done[c] = 1'b0;
      rsp_full_d[c] = 1'b0;
      hold_snoop[c] = 1'b0;
      force_poison[c] = '0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      tb_queue[b].delete();
      p1_valid[b] = 1'b0;
      p1_open[b] = 1'b1;
      p2_valid[b] = 1'b0;
      p3_valid[b] = 1'b0;
      p4_valid[b] = 1'b0;
      sel[b] = 0;
      shown_valid[b] = 1'b0;
      fill_reg[b] = 1'b0;
      hold_fill[b] = 1'b0;
    end
    lk_valid_d = '0;
    evt_valid_d = '0;
    snp_ready_d = '0;
    srsp_valid_d = '0;
    wbb_retire_d = 1'b0;
    rac_filling_d = '0;
    rac_served_d = '0;
    rac_merge_closed_d = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      req[t].active = 1'b0;
      lock[t].main = 1'b0;
      lock[t].victim = 1'b0;
      lock[t].wait_merge = 1'b0;
      lock[t].pending = '0;
      record[t].active = 1'b0;
      rac[t].active = 1'b0;
      loaded[t].active = 1'b0;
      follow_up[t] = 1'b0;
      port_pending[t] = 1'b0;
      follow_check[t] = -1;
      victim_kept_until[t] = -1;
      victim_gone_at[t] = -100000;
      record_gone_at[t] = -100000;
    end
    for (int f = 0; f < NUM_FWD; f++) fwd[f].phase = FWD_IDLE;
    aim_fill = -1;
    aim_step = -1;
    aimed.delete();
    watch_key = -1;
    clear_model();
  endtask

  // scenario helpers
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle(input int limit);
    int n = 0;
    while (n < limit) begin
      bit busy = 1'b0;
      for (int t = 0; t < NUM_TRK; t++) begin
        if (req[t].active || alloc.busy[t] || record[t].active || rac[t].active || loaded[t].active)
          busy = 1'b1;
      end
      for (int f = 0; f < NUM_FWD; f++) if (fwd[f].phase != FWD_IDLE) busy = 1'b1;
      for (int c = 0; c < NUM_CORES; c++)
      if (srsp_queue[c].size() > 0 || intake[c].valid || port_queue[c].size() > 0) busy = 1'b1;
      if (!busy && actions.size() == 0 && wbb.size() == 0) return;
      @(posedge clk);
      n++;
    end
    for (int t = 0; t < NUM_TRK; t++) begin
      if (req[t].active || alloc.busy[t])
        $display(
            "tb: entry %0d active=%0d busy=%0d state=%s granted=%0d acked=%0d line %h",
            t,
            req[t].active,
            alloc.busy[t],
            dut.entries[t].state.name(),
            req[t].granted,
            req[t].acked,
            req[t].addr
        );
      if (record[t].active)
        $display(
            "tb: entry %0d release record line %h fill wait %0d",
            t,
            record[t].addr,
            record[t].fill_wait
        );
    end
    fail("the tracker did not drain");
  endtask

  task automatic wait_granted(input int t, input int limit);
    int n = 0;
    while (!req[t].granted) begin
      @(posedge clk);
      n++;
      if (n > limit) fail($sformatf("entry %0d was not granted", t));
    end
  endtask

  // a miss whose answer the home keeps back for the given cycles
  task automatic issue_miss(input int c, input int id, input core_req_op_e op,
                            input line_addr_t addr, input int delay);
    int t = entry(c, id);
    issue(c, id, op, addr);
    while (!rac[t].active) @(posedge clk);
    rac[t].data_due = cycle + delay;
  endtask

  // a GrantAck that the tracker must report
  task automatic stray_grantack(input int c, input int id, input line_addr_t addr);
    srsp_line_t m = '0;
    m.core = core_t'(c);
    m.op   = SRSP_GRANTACK;
    m.id   = txn_id_t'(id);
    m.addr = addr;
    srsp_queue[c].push_back(m);
    expect_error(SYN_GRANTACK_NONE, c, addr);
  endtask

  task automatic release_ack(input int c);
    hold_ack[c] = 1'b0;
    foreach (actions[i]) begin
      if (actions[i].kind == ACT_SRSP && actions[i].core == c && actions[i].due > cycle + 100000)
        actions[i].due = cycle + 1;
    end
  endtask

  task automatic release_snoop(input int c);
    hold_snoop[c] = 1'b0;
    foreach (actions[i]) begin
      if (actions[i].kind == ACT_SRSP && actions[i].core == c && actions[i].due > cycle + 100000 &&
          actions[i].msg.op != SRSP_GRANTACK)
        actions[i].due = cycle + 1;
    end
  endtask

  task automatic set_line(input line_addr_t addr, input cl_state_e state, input core_vec_t sharers,
                          input bit excl, input int way);
    int key = set_key(addr);
    int i = pool_index(addr);
    dir[key][way].valid = 1'b1;
    dir[key][way].busy = 1'b0;
    dir[key][way].addr = addr;
    dir[key][way].state = state;
    dir[key][way].sharers = sharers;
    dir[key][way].excl = excl;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (sharers[c]) begin
        l1[c][i] = excl ? ((state == CL_M) ? L1_M : L1_E) : L1_S;
        if (l1[c][i] == L1_M) l1_data[c][i] = rand_line();
      end
    end
  endtask

  task automatic clear_model();
    for (int k = 0; k < SET_KEYS; k++) begin
      for (int w = 0; w < WAYS; w++) begin
        dir[k][w].valid = 1'b0;
        dir[k][w].busy = 1'b0;
        dir[k][w].addr = '0;
        dir[k][w].state = CL_I;
        dir[k][w].sharers = '0;
        dir[k][w].excl = 1'b0;
      end
    end
    for (int c = 0; c < NUM_CORES; c++) for (int i = 0; i < POOL; i++) l1[c][i] = L1_I;
    for (int k = 0; k < SET_KEYS; k++) for (int w = 0; w < WAYS; w++) way_freed[k][w] = -100;
    grant_order.delete();
    wake_order.delete();
    for (int t = 0; t < NUM_TRK; t++) replay_count[t] = 0;
  endtask

  task automatic start_forward(input int f, input line_addr_t addr, input msg_type_e kind);
    pass_t pass = '0;
    fwd[f].addr = addr;
    fwd[f].kind = kind;
    fwd[f].phase = FWD_QUEUED;
    pass.kind = PASS_FWD;
    pass.addr = addr;
    pass.fwd = fwd_idx_t'(f);
    pass.fwd_type = kind;
    tb_queue[addr_bank(addr)].push_back(pass);
  endtask

  function automatic int entry(input int c, input int id);
    return c * (1 << TXN_ID_W) + id;
  endfunction

  // lines of one bank: two share a set, the rest are spread
  function automatic line_addr_t line_in(input int bank, input int set, input int tag);
    return make_addr(bank_t'(bank), set_t'(set), tag_t'(tag));
  endfunction

  // directed cases
  task automatic case_ack_frees_entry();
    line_addr_t a = pool[6];
    line_addr_t b = pool[7];
    line_addr_t c = pool[8];
    int t = entry(5, 6);
    int w = entry(6, 6);
    int taken = follows_taken;
    int held = follows_held;
    $display("tb: a GrantAck frees its entry for the next request in the cycle it is taken");
    clear_model();
    set_line(a, CL_E, 8'b0000_0000, 1'b0, 0);
    set_line(b, CL_E, 8'b0000_0000, 1'b0, 0);
    set_line(c, CL_E, 8'b0000_0000, 1'b0, 0);
    hold_ack[5] = 1'b1;
    @(posedge clk);
    issue(5, 6, REQ_RDS, a);
    wait_granted(t, 500);
    wait_cycles(5);

    // another core waits on the line that the release record will hold
    issue(6, 6, REQ_RDX, a);
    wait_cycles(10);
    follow_up[t]   = 1'b1;
    follow_op[t]   = REQ_RDX;
    follow_addr[t] = b;
    release_ack(5);
    while (follows_taken == taken) @(posedge clk);
    wait_granted(t, 500);
    check(req[t].addr == b, "follow-up request lost its line");
    hold_ack[5] = 1'b0;
    release_ack(5);

    // the waiter gets the line once the release record hands it on
    wait_granted(w, 500);
    check(grant_order[grant_order.size()-1] == w || grant_order[grant_order.size()-2] == w,
          "the waiter was not served after the release record");

    // the same ID again on the line of its own record: held until the record clears
    hold_ack[5] = 1'b1;
    issue(5, 7, REQ_RDS, c);
    wait_granted(entry(5, 7), 500);
    follow_up[entry(5, 7)]   = 1'b1;
    follow_op[entry(5, 7)]   = REQ_RDS;
    follow_addr[entry(5, 7)] = c;
    release_ack(5);
    hold_ack[5] = 1'b0;
    wait_idle(3000);
    check(follows_taken == taken + 1 && follows_held == held + 1, $sformatf(
          "follow-up requests: %0d taken at once, %0d held, expected one each",
          follows_taken - taken,
          follows_held - held
          ));
  endtask

  task automatic case_two_writers();
    line_addr_t a = pool[0];
    $display("tb: two cores RdX one line");
    clear_model();
    set_line(a, CL_M, 8'b0000_0001, 1'b1, 0);
    @(posedge clk);
    issue(1, 0, REQ_RDX, a);
    issue(2, 0, REQ_RDX, a);
    wait_idle(2000);
    check(grant_order.size() == 2 && grant_order[0] == entry(1, 0) && grant_order[1] == entry(2, 0),
          "two writers were not served in order");
    check(l1[2][pool_index(a)] == L1_M && l1[1][pool_index(a)] == L1_I && l1[0][pool_index(a
          )] == L1_I, "two writers left the wrong copies");
    check(snoops_done >= 2, "two writers needed a snoop each");
  endtask

  task automatic case_merged_readers();
    line_addr_t a = pool[1];
    int order[$];
    $display("tb: merged readers acknowledge in any order");
    clear_model();
    hold_ack[0] = 1'b1;
    hold_ack[1] = 1'b1;
    hold_ack[2] = 1'b1;
    hold_ack[3] = 1'b1;
    @(posedge clk);
    issue_miss(0, 1, REQ_RDS, a, 80);
    issue(1, 1, REQ_RDS, a);
    issue(2, 1, REQ_RDS, a);
    issue(3, 1, REQ_RDS, a);
    wait_cycles(5);
    issue(4, 1, REQ_RDX, a);
    wait_granted(entry(3, 1), 500);
    wait_granted(entry(0, 1), 500);
    check(merges == 3, $sformatf("expected three merged readers, saw %0d", merges));
    wait_cycles(20);
    order = '{2, 0, 3, 1};
    foreach (order[k]) begin
      check(!req[entry(4, 1)].granted, "writer granted before the last reader acknowledged");
      release_ack(order[k]);
      wait_cycles(urand(3, 12));
    end
    wait_idle(2000);
    check(req[entry(4, 1)].granted || !req[entry(4, 1)].active, "writer never served");
  endtask

  task automatic case_bad_snoop_responses();
    line_addr_t a = pool[2];
    int t = entry(2, 3);
    int expected_errors;
    $display("tb: duplicate, unsnooped and misaddressed snoop responses");
    clear_model();
    set_line(a, CL_E, 8'b0000_0011, 1'b0, 0);
    hold_snoop[1] = 1'b1;
    @(posedge clk);
    issue(2, 3, REQ_RDX, a);
    while (lock[t].pending != 8'b0000_0010) @(posedge clk);
    wait_cycles(5);
    begin
      srsp_line_t m = '0;
      m.op   = SRSP_SNPACK;
      m.tag  = snp_tag_t'(t);
      m.addr = a;
      m.core = 3'd0;
      srsp_queue[0].push_back(m);
      expect_error(SYN_SNP_NOT_PENDING, 0, a);
      m.core = 3'd5;
      srsp_queue[5].push_back(m);
      expect_error(SYN_SNP_NOT_PENDING, 5, a);
      m.core = 3'd1;
      m.addr = pool[3];
      srsp_queue[1].push_back(m);
      expect_error(SYN_SNP_NOT_PENDING, 1, pool[3]);
      stray_grantack(6, 5, a);
    end
    expected_errors = errors_seen + 4;
    wait_cycles(40);
    check(errors_seen == expected_errors, "bad responses were not all reported");
    check(dut.entries[t].state == bd_trk_pkg::TRK_SNOOP && dut.entries[t].pending == 8'b0000_0010,
          "a bad response changed the pending-snoop vector");
    check(!req[t].granted, "completion released before the last real response");
    release_snoop(1);
    wait_idle(2000);
    check(l1[2][pool_index(a)] == L1_M, "the writer did not get the line");
  endtask

  task automatic case_grantack_checks();
    line_addr_t a = pool[4];
    int t = entry(5, 2);
    $display("tb: GrantAck without a grant and with a wrong address");
    clear_model();
    hold_ack[5] = 1'b1;
    set_line(a, CL_E, '0, 1'b0, 0);
    @(posedge clk);
    issue(5, 2, REQ_RDS, a);
    wait_granted(t, 500);
    wait_cycles(5);
    stray_grantack(5, 2, pool[5]);
    stray_grantack(5, 6, a);
    wait_cycles(20);
    check(dut.entries[t].state == bd_trk_pkg::TRK_GRANTED, "a bad GrantAck released the entry");
    release_ack(5);
    wait_idle(2000);
  endtask

  task automatic case_victim_upgrade();
    line_addr_t x = line_in(1, 7, 100);
    line_addr_t y = line_in(1, 7, 101);
    line_addr_t z = line_in(1, 7, 102);
    int t_up = entry(1, 4);
    $display("tb: back-invalidation of a victim whose L1 holds a pending upgrade");
    clear_model();
    pool[6] = x;
    pool[7] = y;
    pool[8] = z;
    set_line(y, CL_S, 8'b0000_0010, 1'b0, 0);
    set_line(z, CL_S, 8'b0000_0000, 1'b0, 1);
    dir[set_key(z)][1].busy = 1'b1;
    hold_snoop[1] = 1'b1;
    @(posedge clk);
    issue(0, 4, REQ_RDX, x);
    while (!lock[entry(0, 4)].victim) @(posedge clk);
    issue(1, 4, REQ_UPG, y);
    wait_cycles(30);
    check(!req[t_up].granted && dut.entries[t_up].state == bd_trk_pkg::TRK_WAIT_LINE,
          "the upgrade did not wait on the victim lock");
    release_snoop(1);
    dir[set_key(z)][1].busy = 1'b0;
    wait_idle(3000);
    check(l1[1][pool_index(y)] == L1_M, "the upgrade was not served with data");
    check(replay_count[t_up] >= 1, "the upgrade never replayed");
  endtask

  task automatic case_forward_order();
    line_addr_t a = pool[9];
    int t0 = entry(0, 5);
    int t1 = entry(1, 5);
    int t2 = entry(2, 5);
    int t3 = entry(3, 5);
    $display("tb: forward waits behind the servable waiters");
    clear_model();
    set_line(a, CL_E, '0, 1'b0, 0);
    hold_ack[0] = 1'b1;
    hold_ack[1] = 1'b1;
    hold_ack[2] = 1'b1;
    @(posedge clk);
    issue(0, 5, REQ_RDS, a);
    wait_granted(t0, 500);
    issue(1, 5, REQ_RDS, a);
    wait_cycles(6);
    issue(2, 5, REQ_RDX, a);
    wait_cycles(10);
    start_forward(3, a, MSG_FWDGETX);
    wait_cycles(10);
    check(fwd[3].phase == FWD_WAIT, "forward on a granted line did not wait");
    issue(3, 5, REQ_RDX, a);
    wait_cycles(10);
    grant_order.delete();
    wake_order.delete();
    release_ack(0);
    wait_granted(t1, 500);
    wait_cycles(10);
    check(fwd[3].phase == FWD_WAIT, "forward went ahead of a servable reader");
    release_ack(1);
    wait_granted(t2, 500);
    wait_cycles(10);
    check(fwd[3].phase == FWD_WAIT && wake_order.size() == 0,
          "forward went ahead of a servable writer");
    release_ack(2);
    wait_idle(3000);
    check(wake_order.size() >= 1 && wake_order[0] == NUM_TRK + 3, "forward was never woken");
    check(grant_order[grant_order.size()-1] == t3, "the writer behind the forward went first");
  endtask

  task automatic case_forward_missing_owner();
    line_addr_t a = pool[10];
    int t0 = entry(4, 6);
    int t1 = entry(5, 6);
    int t2 = entry(6, 6);
    $display("tb: forward on a filling line passes the writers behind the reader");
    clear_model();
    hold_ack[4] = 1'b1;
    @(posedge clk);
    issue_miss(4, 6, REQ_RDX, a, 400);
    wait_cycles(5);
    issue(5, 6, REQ_RDS, a);
    wait_cycles(6);
    issue(6, 6, REQ_RDX, a);
    wait_cycles(10);
    rac[t0].data_due   = cycle;
    rac[t0].victim_out = 1'b0;
    while (!rac[t0].data_in) @(posedge clk);
    wait_cycles(2);
    start_forward(5, a, MSG_FWDGETX);
    wait_cycles(8);
    check(fwd[5].phase == FWD_WAIT, "forward on a filling line did not wait");
    rac[t0].victim_out = 1'b1;
    wait_granted(t0, 500);
    wake_order.delete();
    grant_order.delete();
    release_ack(4);
    wait_idle(3000);
    check(grant_order.size() >= 2 && grant_order[0] == t1, "the reader was not served first");
    check(wake_order.size() >= 1 && wake_order[0] == NUM_TRK + 5, "the forward was not woken");
    check(grant_order[grant_order.size()-1] == t2, "the writer went ahead of the forward");
  endtask

  task automatic case_wbb_wait();
    line_addr_t a = pool[11];
    int t = entry(7, 0);
    wbb_t entry_wbb;
    $display("tb: request waits for the write-back buffer");
    clear_model();
    entry_wbb.addr   = a;
    entry_wbb.retire = cycle + 60;
    wbb.push_back(entry_wbb);
    @(posedge clk);
    issue(7, 0, REQ_RDS, a);
    wait_cycles(40);
    check(dut.entries[t].state == bd_trk_pkg::TRK_WAIT_WBB && replay_count[t] == 0,
          "request did not wait quietly for the buffer");
    wait_idle(2000);
    check(replay_count[t] == 1, $sformatf(
          "expected one replay after the retirement, saw %0d", replay_count[t]));
  endtask

  // until entry t's replay or completion is offered to its bank
  task automatic wait_offered(input bit done, input int bank, input int t, input int limit);
    int waited = 0;
    while (!(done ? (done_valid[bank] && int'(done_pass[bank].trk) == t) :
             (replay_valid[bank] && int'(replay_pass[bank].trk) == t)) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, $sformatf("entry %0d was never offered", t));
  endtask

  task automatic case_full_core_replay();
    line_addr_t a = pool[1];
    line_addr_t b = pool[5];
    int t_full = entry(2, 0);
    int t_other = entry(5, 0);
    int bank = int'(addr_bank(a));
    wbb_t entry_wbb;
    $display("tb: a replay of a full core gives way to other cores' replays");
    clear_model();
    check(addr_bank(b) == addr_bank(a), "the two lines must share a bank");
    entry_wbb.addr = a;
    entry_wbb.retire = cycle + 40;
    wbb.push_back(entry_wbb);
    entry_wbb.addr = b;
    entry_wbb.retire = cycle + 60;
    wbb.push_back(entry_wbb);
    refuse_replay[2] = 1'b1;
    @(posedge clk);
    issue(2, 0, REQ_RDS, a);
    issue(5, 0, REQ_RDS, b);

    // core 2's replay waits in the register, then its buffer fills
    wait_offered(1'b0, bank, t_full, 200);
    rsp_full_d[2] <= 1'b1;
    wait_cycles(150);
    check(replay_count[t_other] == 1 && replay_count[t_full] == 0, $sformatf(
          "with core 2 full, replays: core 5 %0d, core 2 %0d, expected 1 and 0",
          replay_count[t_other], replay_count[t_full]));
    // ingress is told to hold core 2's new requests until the replay is in
    check(alloc.given_back === 8'b0000_0100, $sformatf(
          "with core 2's replay given back, given_back %b, expected core 2 alone",
          alloc.given_back));
    refuse_replay[2] = 1'b0;
    rsp_full_d[2] <= 1'b0;
    wait_idle(2000);
    check(replay_count[t_full] == 1, "the full core's replay never went once it had room");
    check(alloc.given_back === '0, "given_back still set after the replay went");
  endtask

  task automatic case_full_core_completion();
    line_addr_t a = pool[1];
    line_addr_t b = pool[5];
    int t_full = entry(2, 1);
    int t_other = entry(5, 1);
    int bank = int'(addr_bank(a));
    $display("tb: a completion of a full core gives way to other cores' completions");
    clear_model();
    check(addr_bank(b) == addr_bank(a), "the two lines must share a bank");
    set_line(a, CL_M, 8'b0000_0001, 1'b1, 0);
    set_line(b, CL_M, 8'b0000_0010, 1'b1, 1);
    refuse_done[2] = 1'b1;
    hold_snoop[1] = 1'b1;
    @(posedge clk);
    issue(2, 1, REQ_RDX, a);
    issue(5, 1, REQ_RDX, b);

    // core 2's completion waits in the register, then its buffer fills
    wait_offered(1'b1, bank, t_full, 300);
    rsp_full_d[2] <= 1'b1;
    wait_cycles(4);
    release_snoop(1);
    wait_cycles(150);
    check(req[t_other].granted && !req[t_full].granted, $sformatf(
          "with core 2 full, granted: core 5 %0d, core 2 %0d, expected 1 and 0",
          req[t_other].granted, req[t_full].granted));
    check(alloc.given_back === 8'b0000_0100, $sformatf(
          "with core 2's completion given back, given_back %b, expected core 2 alone",
          alloc.given_back));
    refuse_done[2] = 1'b0;
    rsp_full_d[2] <= 1'b0;
    wait_idle(2000);
    check(grant_order.size() == 2, "the full core's completion never went once it had room");
    check(alloc.given_back === '0, "given_back still set after the completion went");
  endtask

  task automatic case_eight_cores();
    line_addr_t a = pool[0];
    $display("tb: eight cores on one line complete in arrival order");
    clear_model();
    set_line(a, CL_M, '0, 1'b0, 0);
    hold_ack[0] = 1'b1;
    @(posedge clk);
    issue(0, 7, REQ_RDX, a);
    wait_granted(entry(0, 7), 500);
    for (int c = 1; c < NUM_CORES; c++) begin
      issue(c, 7, REQ_RDX, a);
      wait_cycles(4);
    end
    wait_cycles(20);
    grant_order.delete();
    release_ack(0);
    wait_idle(5000);
    check(grant_order.size() == NUM_CORES - 1, "not every core was granted");
    for (int c = 1; c < NUM_CORES; c++)
      check(grant_order[c-1] == entry(c, 7), $sformatf(
            "grant %0d went to entry %0d, not core %0d", c - 1, grant_order[c-1], c));
  endtask

  task automatic case_grantack_before_data();
    line_addr_t a = pool[3];
    int t = entry(3, 4);
    int expected_errors;
    $display("tb: a GrantAck before the RAC has served the line is reported");
    clear_model();
    hold_ack[3] = 1'b1;
    @(posedge clk);
    issue_miss(3, 4, REQ_RDX, a, 200);
    wait_cycles(10);
    stray_grantack(3, 4, a);
    expected_errors = errors_seen + 1;
    wait_cycles(20);
    check(errors_seen == expected_errors, $sformatf(
          "cycle %0d: GrantAck of missing entry %0d sent before its response, %0d %s, %0d %s",
          cycle,
          t,
          errors_seen - expected_errors + 1,
          "reports where one was expected",
          srsp_queue[3].size(),
          "message still queued at the core"
          ));
    check(alloc.busy[t] && !alloc.await_ack[t] && !alloc.rel_main[t],
          "the early GrantAck changed the missing entry");
    rac[t].data_due = cycle;
    wait_granted(t, 500);
    wait_cycles(4);
    check(alloc.busy[t] && alloc.await_ack[t], "the served entry does not await its GrantAck");
    release_ack(3);
    wait_idle(2000);
    check(l1[3][pool_index(a)] == L1_M, "the writer did not get the line");
  endtask

  task automatic case_acks_before_fill();
    line_addr_t a = pool[5];
    int b = addr_bank(a);
    int t0 = entry(0, 3);
    int readers[$] = '{entry(1, 3), entry(2, 3)};
    int writer = entry(4, 3);
    int merged = merges;
    int early = early_acks;
    int n = 0;
    $display("tb: owner and readers acknowledge before their fill reaches the bank");
    clear_model();
    @(posedge clk);
    issue_miss(0, 3, REQ_RDS, a, 80);
    issue(1, 3, REQ_RDS, a);
    issue(2, 3, REQ_RDS, a);
    wait_cycles(6);
    issue(4, 3, REQ_RDX, a);
    wait_cycles(20);
    check(merges == merged + 2, $sformatf("expected two merged readers, saw %0d", merges - merged));
    hold_fill[b] = 1'b1;
    rac[t0].data_due = cycle;
    while (!(req[t0].acked && req[readers[0]].acked && req[readers[1]].acked) && n < 500) begin
      @(posedge clk);
      n++;
    end
    wait_cycles(5);
    check(loaded[t0].active && !loaded[t0].fill_done, "the fill left its register");
    check(early_acks == early + 3, $sformatf(
          "expected three GrantAcks before the fill, saw %0d", early_acks - early));
    readers.push_back(t0);
    foreach (readers[i]) begin
      int t = readers[i];
      check(alloc.rel_main[t] && alloc.rel_addr[t] == a && !alloc.busy[t], $sformatf(
            "entry %0d is not idle with a release record after its GrantAck", t));
    end
    check(!req[writer].granted, "the writer was granted while the fill was still due");
    wait_cycles(30);
    check(!req[writer].granted, "the writer was granted while the fill was still due");
    grant_order.delete();
    hold_fill[b] = 1'b0;
    wait_idle(3000);
    check(grant_order.size() == 1 && grant_order[0] == writer,
          "the writer was not served after the fill");
  endtask

  // the answer that a core keeps back while its snoops are held
  function automatic int held_answer(input int c);
    foreach (actions[i]) begin
      if (actions[i].kind == ACT_SRSP && actions[i].core == c && actions[i].due > cycle + 100000 &&
          actions[i].msg.op != SRSP_GRANTACK)
        return i;
    end
    return -1;
  endfunction

  task automatic wait_answer(input int c, input int limit);
    int n = 0;
    while (held_answer(c) < 0) begin
      @(posedge clk);
      n++;
      if (n > limit) fail($sformatf("core %0d was not snooped", c));
    end
  endtask

  // the request that entry t took with its GrantAck is granted on the given line
  task automatic wait_next_granted(input int t, input line_addr_t addr, input int limit);
    int n = 0;
    while (!(req[t].active && req[t].addr == addr && req[t].granted)) begin
      @(posedge clk);
      n++;
      if (n > limit) fail($sformatf("the next request of entry %0d on line %h was not granted", t,
                                    addr));
    end
  endtask

  task automatic case_release_by_event();
    int seen[int];
    string offsets = "";
    $display("tb: lookups of a victim line around the release of its victim lock");
    for (int trial = 0; trial < 48 && !(seen.exists(2) && seen.exists(3)); trial++) begin
      line_addr_t n = line_in(1, 40 + trial, 500);
      line_addr_t v = line_in(1, 40 + trial, 501);
      line_addr_t u = line_in(1, 40 + trial, 502);
      int id = trial % 8;
      int x = entry(0, id);
      int y = entry(2, id);
      clear_model();
      pool[9]  = n;
      pool[10] = v;
      pool[11] = u;
      set_line(v, CL_S, 8'b0000_0010, 1'b0, 0);
      set_line(u, CL_E, '0, 1'b0, 1);
      hold_snoop[1] = 1'b1;
      @(posedge clk);
      // the home answers late, so the fill does not hold the victim line's lookups in P1
      issue_miss(0, id, REQ_RDX, n, 150);
      wait_answer(1, 300);
      check(lock[x].victim && lock[x].victim_addr == v, "the miss did not lock its victim");
      release_snoop(1);
      wait_cycles(trial % 16);
      issue(2, id, REQ_RDS, v);
      wait_granted(y, 1500);
      wait_idle(3000);
      check(lookup_log[y].size() > 0, "the victim line was never looked up");
      // offset of the first lookup from the cycle in which EVT_EVICT_DONE is seen
      seen[int'(lookup_log[y][0]-1-evict_step[x])]++;
    end
    foreach (seen[k]) offsets = {offsets, $sformatf(" %0d", k)};
    $display("tb: first lookups at%s cycles from the event", offsets);
    // stage S is two cycles after the event and stage B three
    check(seen.exists(2) && seen.exists(3), $sformatf(
          "no lookup of the victim line in stage S or B of its release, only at%s", offsets));
  endtask

  task automatic case_p1_hold();
    line_addr_t a = line_in(0, 5, 610);
    line_addr_t near = line_in(0, 5, 611);
    line_addr_t far = line_in(0, 9, 612);
    line_addr_t e = line_in(0, 7, 613);
    line_addr_t f = line_in(0, 7, 614);
    int x = entry(0, 4);
    int y = entry(3, 4);
    int y2 = entry(3, 5);
    $display("tb: a P1 hold while the bank shows another line on p1_next_addr");
    clear_model();
    pool[6] = a;
    pool[7] = near;
    pool[8] = far;
    pool[9] = e;
    pool[10] = f;
    set_line(a, CL_E, '0, 1'b0, 0);
    set_line(near, CL_E, '0, 1'b0, 1);
    set_line(far, CL_E, '0, 1'b0, 0);
    set_line(e, CL_E, '0, 1'b0, 0);
    set_line(f, CL_E, '0, 1'b0, 1);
    hold_ack[0] = 1'b1;
    eager_sel = 1'b1;
    @(posedge clk);
    issue(0, 4, REQ_RDX, a);
    wait_granted(x, 500);
    wait_cycles(8);

    // held in P1 on a locked line while a free line is shown
    issue(2, 4, REQ_RDS, near);
    issue(3, 4, REQ_RDS, a);
    issue(4, 4, REQ_RDS, far);
    wait_cycles(30);
    check(decoy_seen[y], $sformatf(
          "P1 was never held with the request of entry %0d while another line was shown", y));
    check(evt_log[y].size() > 0 && evt_log[y][0] == EVT_WAIT && evt_owner_log[y][0] == x &&
              !req[y].granted, $sformatf(
          "the request of entry %0d held in P1 on line %h did not wait for entry %0d", y, a, x));

    // held in P1 on a free line while a locked line is shown
    issue(2, 5, REQ_RDS, e);
    issue(3, 5, REQ_RDS, f);
    issue(4, 5, REQ_RDS, a);
    wait_cycles(30);
    check(decoy_seen[y2], $sformatf(
          "P1 was never held with the request of entry %0d while another line was shown", y2));
    check(evt_log[y2].size() > 0 && evt_log[y2][0] == EVT_GRANT, $sformatf(
          "the request of entry %0d held in P1 on free line %h was not granted at once", y2, f));
    eager_sel = 1'b0;
    release_ack(0);
    wait_idle(3000);
  endtask

  task automatic case_reset_in_p1();
    line_addr_t a = line_in(2, 30, 900);
    int x = entry(0, 1);
    int y = entry(3, 1);
    int z = entry(5, 2);
    int w = entry(6, 2);
    int quiet = reset_quiet_checks;
    $display("tb: a reset with a lookup in P1");
    clear_model();
    pool[9] = a;
    set_line(a, CL_E, '0, 1'b0, 0);
    hold_ack[0] = 1'b1;
    @(posedge clk);
    issue(0, 1, REQ_RDX, a);
    wait_granted(x, 500);
    wait_cycles(5);
    reset_owner  = x;
    reset_lookup = y;
    issue(3, 1, REQ_RDS, a);
    while (rst_n) @(posedge clk);

    // the models were cleared with the design; the line starts afresh
    set_line(a, CL_E, '0, 1'b0, 0);
    while (!rst_n) @(posedge clk);
    check(reset_quiet_checks >= quiet + RESET_CYCLES - 1, "the reset was not checked");
    hold_ack[5] = 1'b1;
    issue(5, 2, REQ_RDX, a);
    wait_cycles(1);
    issue(6, 2, REQ_RDS, a);
    wait_granted(z, 300);
    wait_cycles(20);
    check(lookup_hit_log[z].size() > 0 && !lookup_hit_log[z][0] && evt_log[z][0] == EVT_GRANT,
          $sformatf("the first request after the reset did not find line %h free", a));
    check(evt_log[w].size() > 0 && evt_log[w][0] == EVT_WAIT && evt_owner_log[w][0] == z &&
              !req[w].granted, $sformatf(
          "a lookup after the reset missed the lock of entry %0d on line %h", z, a));
    release_ack(5);
    wait_idle(2000);
  endtask

  task automatic case_snoop_data_race();
    int waited = data_waits;
    int completed = data_completions;
    $display("tb: snoop responses with data against the choice of the completion pass");
    for (int trial = 0; trial < 6; trial++) begin
      line_addr_t d = line_in(1, 80 + trial, 800);
      line_addr_t s = line_in(2, 80 + trial, 801);
      int x = entry(0, trial);
      int k;
      clear_model();
      pool[10] = d;
      pool[11] = s;
      set_line(d, CL_M, 8'b0000_0010, 1'b1, 0);
      set_line(s, CL_S, 8'b0000_1100, 1'b0, 0);
      hold_snoop[1] = 1'b1;
      hold_snoop[2] = 1'b1;
      hold_snoop[3] = 1'b1;
      @(posedge clk);
      issue(0, trial, REQ_RDX, d);
      issue(4, trial, REQ_RDX, s);
      wait_answer(1, 300);
      wait_answer(2, 300);
      wait_answer(3, 300);
      // the three responses in one cycle, or the one with data up to two cycles later
      for (int c = 1; c <= 3; c++) begin
        k = held_answer(c);
        actions[k].due = cycle + 1 + ((c == 1) ? trial % 3 : 0);
        hold_snoop[c] = 1'b0;
      end
      wait_granted(x, 500);
      wait_granted(entry(4, trial), 500);
      wait_idle(3000);
    end
    check(data_completions == completed + 6, $sformatf(
          "expected six snoop completions with data, saw %0d", data_completions - completed));
    check(data_waits > waited, "no snoop response with data waited in the intake register");

    // a second response with data of the same core, checked in the cycle after the first counted
    begin
      line_addr_t d = line_in(1, 90, 810);
      int x = entry(0, 7);
      int k;
      srsp_line_t again;
      clear_model();
      pool[10] = d;
      set_line(d, CL_M, 8'b0000_0010, 1'b1, 0);
      hold_snoop[1] = 1'b1;
      @(posedge clk);
      issue(0, 7, REQ_RDX, d);
      wait_answer(1, 300);
      k = held_answer(1);
      again = actions[k].msg;
      again.data = ~again.data;
      again.poison = 2'b11;
      actions[k].due = cycle + 1;
      schedule_srsp(1, again, 1);
      expect_error(SYN_SNP_NOT_PENDING, 1, d);
      hold_snoop[1] = 1'b0;
      wait_granted(x, 500);
      check(reported_step[x] == count_step[x] + 1, $sformatf(
            "the second response was checked at %0d, the first counted at %0d",
            reported_step[x],
            count_step[x]
            ));
      wait_idle(2000);
    end
  endtask

  task automatic case_poisoned_snoop();
    line_addr_t d = line_in(1, 100, 820);
    line_addr_t n = line_in(2, 100, 821);
    line_addr_t v = line_in(2, 100, 822);
    line_addr_t u = line_in(2, 100, 823);
    int poisoned = poisoned_completions;
    $display("tb: poisoned snoop responses reach the completion and the eviction");
    clear_model();
    pool[8] = d;
    pool[9] = n;
    pool[10] = v;
    pool[11] = u;
    set_line(d, CL_M, 8'b0000_0010, 1'b1, 0);
    set_line(v, CL_M, 8'b0000_0100, 1'b1, 0);
    set_line(u, CL_E, '0, 1'b0, 1);
    force_poison[1] = 2'b10;
    force_poison[2] = 2'b01;
    @(posedge clk);
    issue(0, 6, REQ_RDX, d);
    issue(3, 6, REQ_RDX, n);
    wait_idle(3000);
    force_poison[1] = '0;
    force_poison[2] = '0;
    check(poisoned_completions == poisoned + 2, $sformatf(
          "expected a poisoned snoop completion and a poisoned eviction, saw %0d",
          poisoned_completions - poisoned
          ));
  endtask

  task automatic case_handon_meets_request();
    int seen[int];
    string offsets = "";
    $display("tb: new requests for a line around the hand-on of its release record");
    for (int trial = 0; trial < 48 && !(seen.exists(-2) && seen.exists(-1) && seen.exists(0));
         trial++) begin
      line_addr_t a = line_in(3, 60 + trial, 700 + trial);
      int id = trial % 8;
      int x = entry(0, id);
      int w = entry(1, id);
      int z = entry(2, id);
      clear_model();
      pool[11] = a;
      set_line(a, CL_E, '0, 1'b0, 0);
      hold_ack[0] = 1'b1;
      @(posedge clk);
      issue(0, id, REQ_RDX, a);
      wait_granted(x, 500);
      issue(1, id, REQ_RDX, a);
      wait_cycles(12);
      release_ack(0);
      hold_ack[0] = 1'b0;
      wait_cycles(trial % 8);
      issue(2, id, REQ_RDX, a);
      wait_granted(w, 800);
      wait_granted(z, 800);
      wait_idle(3000);
      check(lookup_log[z].size() > 0, "the new request was never looked up");
      // offset of its first lookup from the hand-on cycle, the last with rel_main set
      seen[int'(lookup_log[z][0]-record_gone_at[x]+1)]++;
    end
    foreach (seen[k]) offsets = {offsets, $sformatf(" %0d", k)};
    $display("tb: first lookups at%s cycles from the hand-on", offsets);
    // a lookup in stages A and S, whose wait reaches the tracker in stage B or later, and one
    // in stage B
    check(seen.exists(-2) && seen.exists(-1) && seen.exists(0), $sformatf(
          "no new request looked up in stage A, S or B of the hand-on, only at%s", offsets));
  endtask

  task automatic case_ack_with_request();
    line_addr_t a = line_in(0, 120, 830);
    line_addr_t b = line_in(1, 120, 831);
    line_addr_t c = line_in(2, 121, 832);
    line_addr_t d = line_in(3, 122, 833);
    line_addr_t e = line_in(0, 122, 834);
    int x = entry(5, 3);
    int w = entry(6, 3);
    int x2 = entry(5, 4);
    int x3 = entry(5, 5);
    int taken = follows_taken;
    int held = follows_held;
    int waits = grantack_waits;
    int n;
    $display("tb: a GrantAck taken from the intake register as its entry takes the next request");
    clear_model();
    pool[7] = a;
    pool[8] = b;
    pool[9] = c;
    pool[10] = d;
    pool[11] = e;
    set_line(a, CL_E, '0, 1'b0, 0);
    set_line(b, CL_E, '0, 1'b0, 0);
    set_line(c, CL_S, 8'b1000_0000, 1'b0, 0);
    set_line(e, CL_E, '0, 1'b0, 0);

    // next request on another line
    hold_ack[5] = 1'b1;
    @(posedge clk);
    issue(5, 3, REQ_RDS, a);
    wait_granted(x, 500);
    issue(6, 3, REQ_RDX, a);
    wait_cycles(10);
    follow_up[x] = 1'b1;
    follow_op[x] = REQ_RDX;
    follow_addr[x] = b;
    release_ack(5);
    hold_ack[5] = 1'b0;
    n = 0;
    while (follows_taken == taken) begin
      @(posedge clk);
      n++;
      if (n > 100) fail("the GrantAck with a request on another line was never taken");
    end
    wait_next_granted(x, b, 500);
    wait_granted(w, 500);
    wait_idle(2000);

    // next request on the same line
    hold_ack[5] = 1'b1;
    issue(5, 4, REQ_RDS, c);
    wait_granted(x2, 500);
    follow_up[x2] = 1'b1;
    follow_op[x2] = REQ_UPG;
    follow_addr[x2] = c;
    release_ack(5);
    hold_ack[5] = 1'b0;
    n = 0;
    while (follows_held == held) begin
      @(posedge clk);
      n++;
      if (n > 100) fail("the GrantAck with a request on the same line was never taken");
    end
    wait_next_granted(x2, c, 500);
    check(lookup_hit_log[x2].size() > 0 && !lookup_hit_log[x2][0], $sformatf(
          "the upgrade of entry %0d found line %h held after its release record cleared", x2, c));
    wait_idle(2000);

    // the next request's GrantAck waits in the intake register behind the record of line d,
    // which waits for its fill
    hold_fill[addr_bank(d)] = 1'b1;
    follow_up[x3] = 1'b1;
    follow_op[x3] = REQ_RDX;
    follow_addr[x3] = e;
    issue_miss(5, 5, REQ_RDS, d, 10);
    wait_next_granted(x3, e, 800);
    wait_cycles(20);
    check(grantack_waits > waits && intake[5].valid && intake[5].msg.op == SRSP_GRANTACK &&
              !req[x3].acked && record[x3].active && record[x3].addr == d, $sformatf(
          "the GrantAck of entry %0d on line %h did not wait behind the release record of %h",
          x3,
          e,
          d
          ));
    hold_fill[addr_bank(d)] = 1'b0;
    wait_idle(3000);
  endtask

  function automatic int held_grantack(input int c);
    foreach (actions[i]) begin
      if (actions[i].kind == ACT_SRSP && actions[i].core == c && actions[i].due > cycle + 100000 &&
          actions[i].msg.op == SRSP_GRANTACK)
        return i;
    end
    return -1;
  endfunction

  task automatic aim(input int after, input bit request, input int core, input int id,
                     input core_req_op_e op, input line_addr_t addr);
    aimed_t next = '{after, request, core, id, op, addr};
    aimed.push_back(next);
  endtask

  // run from step(), after the bank stand-ins and before the cores drive their SRSP channels
  task automatic aimed_actions();
    if (aim_step < 0) return;
    for (int i = 0; i < aimed.size(); i++) begin
      aimed_t next = aimed[i];
      int k;
      if (cycle - aim_step != next.after) continue;
      aimed.delete(i);
      i--;
      if (next.request) begin
        issue(next.core, next.id, next.op, next.addr);
        continue;
      end
      k = held_grantack(next.core);
      if (k < 0) begin
        fail($sformatf("core %0d has no GrantAck held back to send", next.core));
        continue;
      end
      srsp_queue[next.core].push_back(actions[k].msg);
      actions.delete(k);
    end
  endtask

  function automatic bit lined_up(ref int at[int]);
    return at.exists(-1) && at.exists(1) && at.exists(0) && at[0] >= 4;
  endfunction

  function automatic string offset_list(ref int at[int]);
    string text = "";
    foreach (at[k]) text = {text, $sformatf(" %0d (%0d)", k, at[k])};
    return text;
  endfunction

  // every entry was served and its core holds the GrantAck back
  function automatic bit acks_held(ref int entries[$]);
    foreach (entries[i]) begin
      if (!req[entries[i]].granted || held_grantack(int'(trk_core(entries[i]))) < 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit acks_taken(ref int entries[$]);
    foreach (entries[i]) if (!req[entries[i]].acked) return 1'b0;
    return 1'b1;
  endfunction

  task automatic case_fill_with_ack();
    int owner_cores[3] = '{0, 4, 6};
    int reader_cores[3] = '{1, 5, 7};
    int reader_at[int];
    int owner_at[int];
    int windowed = 0;
    int aligned = 0;
    int exposed = 0;
    $display("tb: GrantAcks of a GetS owner and its merged readers around the fill's event");
    // a lookup after the owner's hand-on is sought but not required, because the order in which
    // a release engine picks its locks is not specified
    for (int trial = 0; trial < 96 && !(trial >= 24 && lined_up(reader_at) && lined_up(owner_at) &&
                                        exposed >= 2); trial++) begin
      int b = 1;
      int s = 130 + trial;
      line_addr_t a = line_in(b, s, 900);
      line_addr_t near = line_in(b, s, 901);
      line_addr_t other = line_in(b, s, 902);
      int id = trial % 8;
      int oc = owner_cores[urand(0, 2)];
      int o = entry(oc, id);
      int p = entry(3, id);
      int readers[$];
      int holders[$];
      longint from[$];
      longint to[$];
      int reader_count = urand(1, 3);
      int reader_lead = (urand(0, 3) == 0) ? urand(0, 1) * 2 - 1 : 0;
      int owner_lead = urand(-1, 1);
      int probe_lag = urand(0, 3);
      bit same_line = urand(0, 1);
      int fill_way;
      int n;
      pass_t blocker = '0;
      string timeline;
      clear_model();
      pool[7] = a;
      pool[8] = near;
      pool[9] = other;
      set_line(near, CL_E, '0, 1'b0, 0);
      @(posedge clk);

      // each reader's entry first misses into way 0 of a set in another bank
      for (int k = 0; k < reader_count; k++) begin
        int r = entry(reader_cores[k], id);
        pool[4+k] = line_in((2 + k) % NUM_BANKS, s, 903);
        issue_miss(reader_cores[k], id, REQ_RDS, pool[4+k], 4);
        check(rac[r].way == 0, $sformatf(
              "the earlier miss of entry %0d took way %0d, not way 0", r, rac[r].way));
        readers.push_back(r);
      end
      wait_idle(2000);

      // the owner's GetS misses into way 1, past the line in way 0, and the readers merge
      holders = readers;
      holders.push_back(o);
      foreach (holders[h]) hold_ack[trk_core(holders[h])] = 1'b1;
      hold_fill[b] = 1'b1;
      issue_miss(oc, id, REQ_RDS, a, 40);
      fill_way = int'(rac[o].way);
      check(fill_way == 1, $sformatf("the miss of entry %0d took way %0d, not way 1", o, fill_way));
      foreach (readers[k]) issue(reader_cores[k], id, REQ_RDS, a);
      n = 0;
      while (!acks_held(holders)) begin
        @(posedge clk);
        n++;
        if (n > 500) fail($sformatf("the owner and readers of line %h were not all served", a));
      end
      check(loaded[o].readers.size() == readers.size(), $sformatf(
            "%0d of %0d readers merged onto the fill of entry %0d",
            loaded[o].readers.size(),
            readers.size(),
            o
            ));
      wait_cycles(4);
      check(fill_held(b) && !loaded[o].fill_done, "the fill left its register");

      // the fill waits in P1 behind a poison update of its set, and the GrantAcks and a request of
      // a third core are timed from the cycle it is known to leave
      watch_key = set_key(a);
      watch_lookups.delete();
      watch_misses.delete();
      watch_fill_at = -1;
      aim_bank = b;
      aim_step = -1;
      aim_fill = o;
      // a GrantAck sent one cycle after the fill is known to leave P1 is taken in the cycle its
      // EVT_FILL_DONE is seen
      foreach (readers[k]) aim(1 + reader_lead, 1'b0, reader_cores[k], 0, REQ_RDS, a);
      aim(1 + owner_lead, 1'b0, oc, 0, REQ_RDS, a);
      aim(2 + probe_lag, 1'b1, 3, id, REQ_RDS, same_line ? a : other);
      blocker.kind = PASS_POISON;
      blocker.addr = near;
      eager_sel = 1'b1;
      tb_queue[b].push_front(blocker);
      hold_fill[b] = 1'b0;
      n = 0;
      while (!(acks_taken(holders) && aimed.size() == 0)) begin
        @(posedge clk);
        n++;
        if (n > 300) fail($sformatf("the GrantAcks on line %h were not all taken", a));
      end
      foreach (holders[h]) hold_ack[trk_core(holders[h])] = 1'b0;
      wait_granted(p, 2000);
      eager_sel = 1'b0;
      wait_idle(3000);
      aim_fill  = -1;
      watch_key = -1;

      check(watch_fill_at >= 0, $sformatf("the EVT_FILL_DONE of entry %0d was never seen", o));
      owner_at[int'(take_step[o]-watch_fill_at)]++;
      foreach (readers[k]) reader_at[int'(take_step[readers[k]]-watch_fill_at)]++;
      timeline = $sformatf("EVT_FILL_DONE of way %0d at %0d", fill_way, watch_fill_at);
      foreach (holders[h]) begin
        int t = holders[h];
        longint start = (take_step[t] > watch_fill_at) ? take_step[t] : watch_fill_at;
        timeline = {
          timeline,
          $sformatf(
              ", %s %0d GrantAck at %0d hand-on at %0d",
              (t == o) ? "owner" : "reader",
              t,
              take_step[t],
              record_gone_at[t] - 1
          )
        };
        // a record holds the line up to the cycle before its hand-on
        from.push_back(start + 1);
        to.push_back(record_gone_at[t] - 2);
      end

      foreach (watch_lookups[i]) begin
        lookup_note_t note = watch_lookups[i];
        bit held = 1'b0;
        bit reader_aligned = 1'b0;
        bit named = 1'b0;
        foreach (holders[h]) begin
          if (int'(note.owner) == holders[h]) named = 1'b1;
          if (note.at < from[h] || note.at > to[h]) continue;
          held = 1'b1;
          if (holders[h] != o && take_step[holders[h]] == watch_fill_at) reader_aligned = 1'b1;
        end
        if (!held) continue;
        windowed++;
        if (reader_aligned) aligned++;
        if (reader_aligned && note.at >= record_gone_at[o]) exposed++;
        check(note.locked[fill_way], $sformatf(
              "lookup of line %h at %0d reports ways %b locked, without way %0d of line %h (%s)",
              note.addr,
              note.at,
              note.locked,
              fill_way,
              a,
              timeline
              ));
        if (note.addr == a)
          check(note.hit && named && !note.remote && !note.mergeable, $sformatf(
                "lookup of held line %h at %0d: hit %0d owner %0d remote %0d mergeable %0d (%s)",
                a,
                note.at,
                note.hit,
                note.owner,
                note.remote,
                note.mergeable,
                timeline
                ));
      end

      // misses of the set take no way that their lookup reported locked
      foreach (watch_misses[i]) begin
        miss_note_t miss = watch_misses[i];
        int found = -1;
        bit held = 1'b0;
        foreach (watch_lookups[j]) if (watch_lookups[j].at == miss.looked) found = j;
        foreach (holders[h]) if (miss.looked >= from[h] && miss.looked <= to[h]) held = 1'b1;
        check(found >= 0, $sformatf("no lookup of the miss of entry %0d decided at %0d", miss.t,
                                    miss.looked + 1));
        if (found >= 0)
          check(!watch_lookups[found].locked[miss.way], $sformatf(
                "the miss of entry %0d took way %0d, which its lookup at %0d reported locked",
                miss.t,
                miss.way,
                miss.looked
                ));
        if (held)
          check(int'(miss.way) != fill_way && !(miss.victim && miss.victim_addr == a), $sformatf(
                "the miss of entry %0d looked up at %0d took way %0d, victim %0d line %h (%s)",
                miss.t,
                miss.looked,
                miss.way,
                miss.victim,
                miss.victim_addr,
                timeline
                ));
      end
    end
    $display("tb: reader GrantAcks at%s cycles from the fill's event, owner GrantAcks at%s",
             offset_list(reader_at), offset_list(owner_at));
    $display("tb: lookups of the set while a record held the line %0d, %0d %s, %0d %s", windowed,
             aligned, "of them a reader's acknowledged in the event's cycle", exposed,
             "of these after the owner's hand-on");
    check(lined_up(reader_at) && lined_up(owner_at), $sformatf(
          "GrantAcks not taken four times in the fill event's cycle and once either side: %s%s%s%s",
          "readers at", offset_list(reader_at), ", owners at", offset_list(owner_at)));
    check(aligned > 0, $sformatf("%s %s", "no lookup of the set while the record of a reader",
                                 "acknowledged in the fill event's cycle held the line"));
  endtask

  task automatic case_random(input int length);
    $display("tb: random races for %0d cycles", length);
    clear_model();
    for (int i = 0; i < POOL; i++) begin
      // two sets of one bank collide, plus lines in the other banks
      if (i < 6) pool[i] = line_in(2, 3 + (i % 2), 200 + i);
      else pool[i] = line_in(i % NUM_BANKS, 9, 300 + i);
    end
    pool_size = POOL;
    ack_delay_max = 12;
    snoop_delay_max = 8;
    issue_random = 1'b1;
    fwd_random = 1'b1;
    garbage_random = 1'b1;
    drop_random = 1'b1;
    follow_random = 1'b1;
    full_random = 1'b1;
    wait_cycles(length);
    full_random = 1'b0;
    rsp_full_d <= '0;
    issue_random = 1'b0;
    fwd_random = 1'b0;
    garbage_random = 1'b0;
    drop_random = 1'b0;
    follow_random = 1'b0;
    wait_idle(20000);
  endtask

  // under Verilator each case is the one branch of a fork, which gets a C++ function of its
  // own. Called directly, all the cases were inlined into one function that took gcc over 25
  // minutes. Verilator runs the branch at once and resumes this block as it ends, as a call
  // would. Other simulators schedule both, which reorders the case against the clocked
  // processes, so they call it.
`ifdef VERILATOR
  `define RUN_CASE(call) fork call; join
`else
  `define RUN_CASE(call) call;
`endif

  initial begin
    string only;
    rng = 32'h1234_5678;
    if ($value$plusargs("seed=%d", rng)) rng = rng * 32'h9E37_79B9 + 1;
    cycle = 0;
    trace = $test$plusargs("trace");

    // the first failure stops the run, so the state printed at the end is the state it saw
    error_limit = 1;
    rst_n = 1'b0;
    wbb_retire_addr_d = '0;
    fill_serial = 0;
    reset_lookup = -1;
    reset_request = 1'b0;
    reset_left = 0;
    reset_edges = 0;
    after_reset = 1'b1;
    eager_sel = 1'b0;
    follow_random = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      lk_addr_d[b] = '0;
      evt_d[b] = '0;
      p1_load_n[b] = 1'b0;
      p1_next_valid_n[b] = 1'b0;
      p1_next_addr_n[b] = '0;
    end
    for (int c = 0; c < NUM_CORES; c++) srsp_d[c] = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      decoy_seen[t] = 1'b0;
      count_step[t] = -100;
      reported_step[t] = -100;
      take_step[t] = -100;
      alloc_step[t] = -100;
      evict_step[t] = -100;
    end
    reset_model();
    follows_taken = 0;
    follows_held = 0;
    ack_delay_max = 6;
    snoop_delay_max = 6;
    pool_size = POOL;
    for (int i = 0; i < POOL; i++) pool[i] = line_in(i % NUM_BANKS, 20 + i, 40 + i);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // a case named on the command line runs alone
    if ($value$plusargs("case=%s", only)) begin
      case (only)
        "grantack_before_data": `RUN_CASE(case_grantack_before_data())
        "release_by_event": `RUN_CASE(case_release_by_event())
        "p1_hold": `RUN_CASE(case_p1_hold())
        "full_core_replay": `RUN_CASE(case_full_core_replay())
        "full_core_completion": `RUN_CASE(case_full_core_completion())
        "reset_in_p1": `RUN_CASE(case_reset_in_p1())
        "snoop_data_race": `RUN_CASE(case_snoop_data_race())
        "poisoned_snoop": `RUN_CASE(case_poisoned_snoop())
        "handon_meets_request": `RUN_CASE(case_handon_meets_request())
        "ack_with_request": `RUN_CASE(case_ack_with_request())
        "fill_with_ack": `RUN_CASE(case_fill_with_ack())
        default: fail($sformatf("no case %s", only));
      endcase
    end else begin
      `RUN_CASE(case_two_writers())
      `RUN_CASE(case_merged_readers())
      `RUN_CASE(case_bad_snoop_responses())
      `RUN_CASE(case_grantack_checks())
      `RUN_CASE(case_victim_upgrade())
      `RUN_CASE(case_wbb_wait())
      `RUN_CASE(case_full_core_replay())
      `RUN_CASE(case_full_core_completion())
      `RUN_CASE(case_eight_cores())
      `RUN_CASE(case_forward_order())
      `RUN_CASE(case_forward_missing_owner())
      `RUN_CASE(case_ack_frees_entry())
      `RUN_CASE(case_acks_before_fill())
      `RUN_CASE(case_release_by_event())
      `RUN_CASE(case_p1_hold())
      `RUN_CASE(case_reset_in_p1())
      `RUN_CASE(case_snoop_data_race())
      `RUN_CASE(case_poisoned_snoop())
      `RUN_CASE(case_handon_meets_request())
      `RUN_CASE(case_ack_with_request())
      `RUN_CASE(case_fill_with_ack())
      `RUN_CASE(case_random(30000))
    end

    check(err_expect.size() == 0, $sformatf(
          "%0d expected error reports never came", err_expect.size()));
    $display("tb: grants %0d, snoop completions %0d, evictions %0d, merges %0d, waits %0d", grants,
             snoops_done, evicts, merges, waits);
    $display("tb: forward waits %0d, forward wakes %0d, replays %0d, errors %0d", fwd_waits,
             fwd_wakes, replays, errors_seen);
    $display("tb: refused merges %0d, readers served %0d, GrantAcks before the fill %0d",
             merges_refused, reader_serves, early_acks);
    $display("tb: misses that met a locked way %0d", locked_victims);
    $display("tb: requests taken with their GrantAck %0d, held by the record %0d", follows_taken,
             follows_held);
    $display(
        "tb: completions with data %0d, poisoned %0d, intake waits %0d data and %0d GrantAck",
        data_completions, poisoned_completions, data_waits, grantack_waits);
    $display("tb: P1 holds with another line shown %0d, lookups in a hand-on cycle %0d", decoys,
             handon_lookups);
    finish("tracker");
  end

`undef RUN_CASE

  // what was still open when a check failed
  final begin
    if (errors != 0) begin
      for (int t = 0; t < NUM_TRK; t++) begin
        if (req[t].active)
          $display(
              "tb:   entry %0d %s line %h state %s granted %0d rac %0d data %0d/%0d out %0d",
              t,
              req[t].op.name(),
              req[t].addr,
              dut.entries[t].state.name(),
              req[t].granted,
              rac[t].active,
              rac[t].data_in,
              rac[t].data_due,
              rac[t].victim_out
          );
        if (record[t].active)
          $display(
              "tb:   entry %0d release record line %h fill wait %0d",
              t,
              record[t].addr,
              record[t].fill_wait
          );
      end
      for (int f = 0; f < NUM_FWD; f++) begin
        if (fwd[f].phase != FWD_IDLE)
          $display("tb:   forward %0d %s line %h", f, fwd[f].phase.name(), fwd[f].addr);
      end
    end
  end

endmodule
