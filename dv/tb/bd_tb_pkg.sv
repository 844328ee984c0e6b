package bd_tb_pkg;
  import bd_pkg::*;

  localparam int NUM_REMOTE = 2;
  localparam int NUM_AGENTS = NUM_CORES + NUM_REMOTE;
  localparam int NUM_NODES = 9;
  localparam int NUM_VNETS = 4;
  localparam int DUT_NODE = 0;
  localparam int HISTORY_DEPTH = 64;
  localparam int FABRIC_LIFETIME = 1024;

  // knobs, set from plusargs by the test sequencer
  string test_name = "";
  int unsigned seed = 1;
  int fabric_lat = 8;
  int fabric_jitter = 8;
  int fault_pct = 0;
  int req_bound = 4000;
  longint unsigned cycle_budget = 400000;
  int snp_stall_pct = 20;
  int rsp_stall_pct = 20;
  int out_stall_pct = 10;
  int in_gap_pct = 10;
  int srsp_gap_pct = 10;
  int dat_to_home_extra = 0;
  int remote_unblock_delay = 0;
  bit home_hold_wback = 0;
  int round_trip = 0;
  bit fabric_in_order = 0;
  bit trace = 0;

  // outbound ready held low by a directed test, or in random stretches
  bit out_hold[NUM_VNETS];
  int out_stretch_pct = 0;
  int out_stretch_max = 0;

  // poisoned data is counted instead of failing the test
  bit poison_ok = 0;
  int l1_poisoned_beats = 0;
  int remote_poisoned_lines = 0;
  int dut_poisoned_lines = 0;

  longint unsigned cycle = 0;

  // pseudo-random numbers, one stream for the whole testbench
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void rng_seed(int unsigned value);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(value) * 64'hBF58_476D_1CE4_E5B9);
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int unsigned rnd32();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned rnd(int unsigned n);
    return (n == 0) ? 0 : rnd32() % n;
  endfunction

  function automatic bit chance(int pct);
    return rnd(100) < pct;
  endfunction

  // failures
  int unsigned errors = 0;
  int unsigned max_errors = 20;

  function automatic void note(string who, string what);
    if (trace) $display("%0d %s %s", cycle, who, what);
  endfunction

  function automatic string hex_addr(line_addr_t addr);
    return $sformatf("line %h", addr);
  endfunction

  // address pool shared by every agent
  line_addr_t pool[$];

  // line contents: every word carries the line's value mixed with its address
  function automatic logic [WORD_W-1:0] addr_mix(line_addr_t addr, int word);
    logic [63:0] x;
    x = {24'h5A_C3E1, addr} * 64'h9E37_79B9_7F4A_7C15;
    x ^= 64'(word + 1) * 64'hC2B2_AE3D_27D4_EB4F;
    return x;
  endfunction

  function automatic line_t make_line(line_addr_t addr, longint unsigned value);
    /*verilator no_inline_task*/
    line_t line;
    for (int w = 0; w < WORDS_PER_LINE; w++) line[w*WORD_W+:WORD_W] = value ^ addr_mix(addr, w);
    return line;
  endfunction

  function automatic bit line_value(line_addr_t addr, line_t line, output longint unsigned value);
    /*verilator no_inline_task*/
    value = line[WORD_W-1:0] ^ addr_mix(addr, 0);
    return line == make_line(addr, value);
  endfunction

  // shadow memory: the latest value stored to each line in global order
  longint unsigned store_count = 0;
  longint unsigned latest[line_addr_t];
  bit lost[line_addr_t];
  longint unsigned loads_checked = 0;

  // lines the home poisoned when a cluster reset lost their data, until the next store
  bit reset_poisoned[line_addr_t];

  function automatic longint unsigned latest_value(line_addr_t addr);
    return latest.exists(addr) ? latest[addr] : 0;
  endfunction

  // a cache reset loses dirty data, so the next value seen is taken as the latest
  // single writer or many readers, over the L1s and the remote clusters
  cl_state_e agent_state[NUM_AGENTS][line_addr_t];
  int writers[line_addr_t];
  int readers[line_addr_t];
  line_addr_t touched[$];

  function automatic cl_state_e get_state(int agent, line_addr_t addr);
    return agent_state[agent].exists(addr) ? agent_state[agent][addr] : CL_I;
  endfunction

  // L1 commands for directed tests
  typedef enum int {
    CMD_LOAD,
    CMD_STORE,
    CMD_EVICT
  } cmd_kind_e;

  typedef struct {
    cmd_kind_e  kind;
    line_addr_t addr;
  } cmd_t;

  cmd_t l1_cmd[NUM_CORES][$];
  cmd_t rc_cmd[NUM_REMOTE][$];

  // agent modes and progress
  typedef enum int {
    MODE_DIRECTED,
    MODE_RANDOM,
    MODE_STREAM
  } agent_mode_e;

  agent_mode_e l1_mode = MODE_DIRECTED;
  agent_mode_e rc_mode = MODE_DIRECTED;
  int l1_issue_pct = 30;
  int l1_store_pct = 30;
  int l1_evict_pct = 10;
  int stream_rdx_pct = 0;
  int rc_issue_pct = 5;
  int rc_store_pct = 30;
  int rc_evict_pct = 10;
  longint unsigned l1_ops_left[NUM_CORES];
  longint unsigned rc_ops_left[NUM_REMOTE];
  int l1_busy[NUM_CORES];
  int rc_busy[NUM_REMOTE];
  line_addr_t stream_next[NUM_CORES];

  // where a streaming core finds its next line
  typedef enum int {
    PICK_OWN,    // pool entries of its own index modulo NUM_CORES, or its next line
    PICK_POOL,   // any pool line
    PICK_FRESH   // a line never streamed before, in a random bank and set
  } stream_pick_e;

  stream_pick_e stream_pick = PICK_OWN;
  int fresh_lines = 0;
  int snoops_taken = 0;

  // per-core records for directed checks
  typedef struct {
    line_addr_t addr;
    core_rsp_op_e op;
    int first_beat;
  } rsp_rec_t;

  rsp_rec_t l1_rsp_log[NUM_CORES][$];

  // remote read timing at the ports
  typedef enum int {
    SPLIT_REQ,
    SPLIT_TRIP,
    SPLIT_DAT,
    SPLIT_ACK,
    NUM_SPLITS
  } split_e;

  bit timing_on = 0;
  longint unsigned core_req_taken[line_addr_t];
  longint unsigned dat_shown[line_addr_t];
  longint split_sum[NUM_SPLITS];
  int split_count[NUM_SPLITS];
  longint split_max[NUM_SPLITS];
  int trips_off = 0;
  int trips_held = 0;

  function automatic void note_split(split_e which, longint value);
    if (split_count[which] == 0 || value > split_max[which]) split_max[which] = value;
    split_sum[which] += value;
    split_count[which]++;
  endfunction

  function automatic real split_mean(split_e which);
    return split_count[which] == 0 ? 0.0 : real'(split_sum[which]) / real'(split_count[which]);
  endfunction
  int first_beat_max = 0;
  longint unsigned responses_delivered = 0;
  longint unsigned wback_delivered = 0;
  int max_req_latency = 0;

  // fabric messages
  typedef struct {
    vnet_e vnet;
    fab_hdr_t hdr;
    line_t data;
    logic poison;
    logic [CRC_W-1:0] crc;
    longint unsigned due;
    int fault;
  } tb_msg_t;

  function automatic logic [CRC_W-1:0] msg_crc(tb_msg_t msg);
    if (msg.vnet == VNET_DAT) return crc_dat(msg.hdr, msg.data, msg.poison);
    return crc_hdr(msg.hdr);
  endfunction

  function automatic tb_msg_t make_msg(msg_type_e msg_type, int src, int dst, line_addr_t addr,
                                       req_tag_t tag);
    tb_msg_t msg;
    msg.vnet = msg_vnet(msg_type);
    msg.hdr = '0;
    msg.hdr.msg_type = msg_type;
    msg.hdr.src = node_t'(src);
    msg.hdr.dst = node_t'(dst);
    msg.hdr.addr = addr;
    msg.hdr.tag = tag;
    msg.hdr.dirty = (msg_type == MSG_SHWB || msg_type == MSG_PUTM);
    msg.data = '0;
    msg.poison = 0;
    msg.due = 0;
    msg.fault = 0;
    return msg;
  endfunction

  function automatic string msg_text(tb_msg_t msg);
    return $sformatf(
        "%s %0d->%0d %s tag c%0d e%0d n%0d g%0d a%0d x%0d seq %0d ep %0d gr %0d",
        msg.hdr.msg_type.name(),
        msg.hdr.src,
        msg.hdr.dst,
        hex_addr(
            msg.hdr.addr
        ),
        msg.hdr.tag.cluster,
        msg.hdr.tag.epoch,
        msg.hdr.tag.entry,
        msg.hdr.tag.gen,
        msg.hdr.tag.attempt,
        msg.hdr.tag.escalated,
        msg.hdr.seq,
        msg.hdr.dst_epoch,
        msg.hdr.grant
    );
  endfunction

  // unordered bags, one per destination node and vnet
  tb_msg_t bag[NUM_NODES][NUM_VNETS][$];
  tb_msg_t dut_history[$];
  int faults_crc = 0;
  int faults_dup = 0;
  int faults_replay = 0;
  int msgs_to_dut = 0;

  // With round_trip set, a GetS taken at the REQ port at cycle t has its Data on the DAT port
  // at exactly t + round_trip when the home answers at once. The port register takes one cycle
  // of the way back.
  function automatic int flight_time(tb_msg_t msg);
    int lat;
    if (round_trip > 0) begin
      lat = msg.hdr.dst == HOME_NODE ? round_trip / 2 : round_trip - round_trip / 2 - 1;
      lat += int'(rnd(fabric_jitter + 1)) - fabric_jitter / 2;
    end else lat = fabric_lat + rnd(fabric_jitter + 1);
    if (msg.vnet == VNET_DAT && msg.hdr.dst == HOME_NODE && msg.hdr.src == DUT_NODE)
      lat += dat_to_home_extra;
    return lat < 1 ? 1 : lat;
  endfunction

  // extra flight time for chosen messages, count < 0 holds every match
  typedef struct {
    msg_type_e msg_type;
    int src;
    bit any_addr;
    line_addr_t addr;
    int extra;
    int count;
  } hold_rule_t;

  hold_rule_t hold_rules[$];
  int messages_held = 0;

  function automatic int hold_time(tb_msg_t msg);
    foreach (hold_rules[i])
    if (hold_rules[i].count != 0 && hold_rules[i].msg_type == msg.hdr.msg_type &&
          hold_rules[i].src == int'(msg.hdr.src) &&
          (hold_rules[i].any_addr || hold_rules[i].addr == msg.hdr.addr)) begin
      if (hold_rules[i].count > 0) hold_rules[i].count--;
      messages_held++;
      return hold_rules[i].extra;
    end
    return 0;
  endfunction

  function automatic void bag_put(tb_msg_t msg);
    msg.due = cycle + longint'(flight_time(msg)) + longint'(hold_time(msg));
    bag[msg.hdr.dst][msg.vnet].push_back(msg);
  endfunction

  // Faults are extra copies only, so the original always arrives intact. A duplicate
  // or replay of ClusterResetAck is not injected because no check covers it.
  // a raw message for the DUT, as built by a directed test
  // every message the DUT sent, for directed checks
  tb_msg_t dut_sent[$];
  longint unsigned dut_sent_cycle[$];
  epoch_t dut_epoch = 0;
  bit dut_registered = 0;

  function automatic bit cluster_type(msg_type_e msg_type, vnet_e vnet);
    /*verilator no_inline_task*/
    case (vnet)
      VNET_REQ: return msg_type inside {MSG_GETS, MSG_GETX, MSG_UPG};
      VNET_RSP:
      return msg_type inside {MSG_UNBLOCK, MSG_FWDACK, MSG_SHACK, MSG_INVACK, MSG_NACKSD, MSG_CLRESET};
      VNET_DAT: return msg_type inside {MSG_DATA, MSG_SHWB, MSG_PUTM};
      default: return 0;
    endcase
  endfunction

  // a message sent by the DUT must be well formed
  // home state visible to tests
  int home_busy_lines = 0;
  int home_dropped = 0;
  int home_nacks = 0;
  int home_stale_putm = 0;
  int home_putm_from_requester = 0;
  int home_faults_dropped = 0;
  int home_faults_taken = 0;
  int home_duplicate_resets = 0;
  int home_reset_poisoned = 0;
  int home_wrap_wait_cycles = 0;

  // home lines that a test follows, refreshed every cycle
  line_addr_t watch_lines[$];
  bit watch_poison[$];
  int watch_owner[$];
  bit watch_value_ok[$];
  longint unsigned watch_value[$];

  function automatic int watch(line_addr_t addr);
    foreach (watch_lines[i]) if (watch_lines[i] == addr) return i;
    watch_lines.push_back(addr);
    watch_poison.push_back(0);
    watch_owner.push_back(-1);
    watch_value_ok.push_back(1);
    watch_value.push_back(0);
    return watch_lines.size() - 1;
  endfunction

  // messages the DUT took, and what it was given
  tb_msg_t dut_received[$];
  longint unsigned dut_received_cycle[$];
  int faults_delivered = 0;

  // cache resets of the DUT
  bit dut_was_reset = 0;
  bit req_open = 0;
  bit cluster_acked = 0;
  longint unsigned cluster_ack_cycle = 0;
  int cluster_acks = 0;
  bit l1_early = 0;
  bit l1_eager = 0;

  // directed tests: a core that takes no responses, a core that issues on one ID only
  bit rsp_hold[NUM_CORES];
  bit snp_hold[NUM_CORES];
  bit srsp_hold[NUM_CORES];

  // SnpInv taken by a core whose Upg for the line is open or on its REQ port
  typedef struct {
    int core;
    line_addr_t addr;
    longint unsigned taken;
    longint unsigned upg_sent;
  } inv_on_upg_t;

  inv_on_upg_t inv_on_upg[$];
  int l1_id_pick[NUM_CORES] = '{default: -1};
  logic [BEATS-1:0] l1_last_poison[NUM_CORES];
  int l1_wb[NUM_CORES];

  // core messages sent as given, outside the L1 protocol, for the core-side checks
  typedef struct {
    bit srsp;
    logic [1:0] op;
    txn_id_t id;
    snp_tag_t tag;
    line_addr_t addr;
  } raw_core_t;

  raw_core_t l1_raw[NUM_CORES][$];
  longint unsigned l1_raw_taken[NUM_CORES][$];

  // the next request on an ID, offered around the GrantAck of the grant for a line
  typedef enum int {
    FOLLOW_WITH,
    FOLLOW_BEFORE,
    FOLLOW_WRONG_ACK
  } follow_e;

  // FOLLOW_WRONG_ACK sends a GrantAck for wrong_addr with the request, and the right one
  // ack_delay cycles later
  typedef struct {
    line_addr_t granted;
    follow_e when;
    core_req_op_e op;
    line_addr_t addr;
    line_addr_t wrong_addr;
    int ack_delay;
  } follow_t;

  follow_t l1_follow[NUM_CORES][$];

  // bodies called from many places live in a class so the simulator builds them once
  class bd_tb_lib;

    static function void fail(string where, string what);
      errors++;
      $error("cycle %0d %s: %s", cycle, where, what);
      if (errors >= max_errors) begin
        $display("TEST FAILED: %0d errors, stopping", errors);
        $finish;
      end
    endfunction

    static function line_t shadow_store(line_addr_t addr);
      store_count++;
      latest[addr] = store_count;
      if (lost.exists(addr)) lost.delete(addr);
      if (reset_poisoned.exists(addr)) reset_poisoned.delete(addr);
      return make_line(addr, store_count);
    endfunction

    static function void shadow_check(line_addr_t addr, line_t line, string who);
      longint unsigned value;
      loads_checked++;
      if (!line_value(addr, line, value)) begin
        fail(who, $sformatf("%s: data is not a line written to this address", hex_addr(addr)));
        return;
      end
      if (lost.exists(addr)) begin
        if (value > store_count)
          fail(who, $sformatf("%s: value %0d never stored", hex_addr(addr), value));
        latest[addr] = value;
        lost.delete(addr);
        return;
      end
      if (value != latest_value(addr))
        fail(who, $sformatf(
             "%s: read value %0d, latest store %0d", hex_addr(addr), value, latest_value(addr)));
    endfunction

    static function void shadow_lose_all();
      foreach (pool[i]) lost[pool[i]] = 1;
      foreach (latest[addr]) lost[addr] = 1;
    endfunction

    static function void set_state(int agent, line_addr_t addr, cl_state_e state);
      cl_state_e old;
      old = get_state(agent, addr);
      if (!writers.exists(addr)) begin
        writers[addr] = 0;
        readers[addr] = 0;
      end
      if (old == CL_E || old == CL_M) writers[addr]--;
      else if (old == CL_S) readers[addr]--;
      if (state == CL_E || state == CL_M) writers[addr]++;
      else if (state == CL_S) readers[addr]++;
      if (state == CL_I) agent_state[agent].delete(addr);
      else agent_state[agent][addr] = state;
      touched.push_back(addr);
    endfunction

    static function string holders(line_addr_t addr);
      string text;
      text = "";
      for (int a = 0; a < NUM_AGENTS; a++)
      if (get_state(a, addr) != CL_I)
        text = {
          text,
          $sformatf(
              " %s%0d:%s",
              a < NUM_CORES ? "l1_" : "cluster",
              a < NUM_CORES ? a : a - NUM_CORES + 1,
              get_state(
                  a, addr
              ).name()
          )
        };
      return text;
    endfunction

    static function void check_swmr();
      while (touched.size() > 0) begin
        line_addr_t addr;
        addr = touched.pop_front();
        if (writers[addr] > 1 || (writers[addr] == 1 && readers[addr] > 0))
          fail("swmr", $sformatf("%s held by%s", hex_addr(addr), holders(addr)));
      end
    endfunction

    static function void note_latency(string who, int latency);
      if (latency > max_req_latency) max_req_latency = latency;
      if (latency > req_bound) fail(who, $sformatf("request outstanding %0d cycles", latency));
    endfunction

    static function tb_msg_t corrupt(tb_msg_t msg);
      int flips;
      flips = 1 + rnd(3);
      for (int i = 0; i < flips; i++) begin
        int unsigned pick;
        pick = rnd(msg.vnet == VNET_DAT ? FAB_DAT_W : FAB_MSG_W);
        if (pick < CRC_W) msg.crc[pick] ^= 1'b1;
        else if (msg.vnet == VNET_DAT && pick == CRC_W) msg.poison ^= 1'b1;
        else if (msg.vnet == VNET_DAT && pick < CRC_W + 1 + LINE_W) msg.data[pick-CRC_W-1] ^= 1'b1;
        else begin
          logic [FAB_HDR_W-1:0] bits;
          bits = msg.hdr;
          bits[pick%FAB_HDR_W] ^= 1'b1;
          msg.hdr = bits;
        end
      end
      return msg;
    endfunction

    static function void inject_fault(tb_msg_t msg);
      int kind;
      tb_msg_t copy;
      kind = rnd(3);
      if (kind != 0 && msg.hdr.msg_type == MSG_CLRESETACK) kind = 0;
      if (kind == 2 && dut_history.size() == 0) kind = 1;
      case (kind)
        0: begin
          copy = corrupt(msg);
          if (msg_crc(copy) == copy.crc) return;
          copy.fault = 1;
          faults_crc++;
        end
        1: begin
          copy = msg;
          copy.fault = 2;
          faults_dup++;
        end
        default: begin
          copy = dut_history[rnd(dut_history.size())];
          copy.fault = 3;
          faults_replay++;
        end
      endcase
      copy.due = cycle + longint'(flight_time(copy)) + longint'(rnd(4 * fabric_lat + 16));
      bag[DUT_NODE][copy.vnet].push_back(copy);
    endfunction

    static function void fabric_send(tb_msg_t msg);
      if (msg.hdr.dst >= NUM_NODES) begin
        fail("fabric", $sformatf("no such node: %s", msg_text(msg)));
        return;
      end
      msg.crc = msg_crc(msg);
      if (trace) $display("%0d fabric %s", cycle, msg_text(msg));
      bag_put(msg);
      if (msg.hdr.dst == DUT_NODE) begin
        msgs_to_dut++;
        if (fault_pct > 0 && chance(fault_pct)) inject_fault(msg);
        if (msg.hdr.msg_type != MSG_CLRESETACK) begin
          dut_history.push_back(msg);
          if (dut_history.size() > HISTORY_DEPTH) void'(dut_history.pop_front());
        end
      end
    endfunction

    static function void fabric_inject(tb_msg_t msg);
      msg.crc = msg_crc(msg);
      msg.due = cycle;
      bag[DUT_NODE][msg.vnet].push_back(msg);
    endfunction

    // a copy of a message the DUT sent, delivered again to the home
    static function void home_inject(tb_msg_t msg, int fault, int delay);
      msg.crc   = msg_crc(msg);
      msg.fault = fault;
      msg.due   = cycle + longint'(delay);
      bag[HOME_NODE][msg.vnet].push_back(msg);
    endfunction

    static function bit fabric_take(int node, vnet_e vnet, output tb_msg_t msg);
      int due  [$];
      int pick;
      for (int i = 0; i < bag[node][vnet].size(); i++)
      if (bag[node][vnet][i].due <= cycle) due.push_back(i);
      if (due.size() == 0) return 0;
      if (fabric_in_order) begin
        pick = due[0];
        foreach (due[k]) if (bag[node][vnet][due[k]].due < bag[node][vnet][pick].due) pick = due[k];
      end else pick = due[rnd(due.size())];
      msg  = bag[node][vnet][pick];
      bag[node][vnet].delete(pick);
      return 1;
    endfunction

    static function int fabric_pending();
      int count;
      count = 0;
      for (int n = 0; n < NUM_NODES; n++)
      for (int v = 0; v < NUM_VNETS; v++)
      for (int i = 0; i < bag[n][v].size(); i++) if (bag[n][v][i].fault == 0) count++;
      return count;
    endfunction

    static function int count_sent(msg_type_e msg_type, line_addr_t addr, bit any_addr);
      int count;
      count = 0;
      foreach (dut_sent[i])
      if (dut_sent[i].hdr.msg_type == msg_type && (any_addr || dut_sent[i].hdr.addr == addr))
        count++;
      return count;
    endfunction

    static function bit check_dut_msg(tb_msg_t msg);
      string text;
      text = msg_text(msg);
      if (msg.crc != msg_crc(msg)) begin
        fail("dut out", $sformatf("bad CRC %h: %s", msg.crc, text));
        return 0;
      end
      if (!cluster_type(msg.hdr.msg_type, msg.vnet)) begin
        fail("dut out", $sformatf("type not legal on vnet %s: %s", msg.vnet.name(), text));
        return 0;
      end
      if (msg.hdr.src != DUT_NODE) begin
        fail("dut out", $sformatf("wrong src: %s", text));
        return 0;
      end
      if (msg.hdr.msg_type == MSG_DATA) begin
        if (msg.hdr.dst == DUT_NODE || msg.hdr.dst >= HOME_NODE ||
            msg.hdr.dst != node_t'(msg.hdr.tag.cluster)) begin
          fail("dut out", $sformatf("Data not sent to its requester: %s", text));
          return 0;
        end
        if (msg.hdr.grant == GRANT_NONE)
          fail("dut out", $sformatf("Data without a grant: %s", text));
      end else if (msg.hdr.dst != HOME_NODE) begin
        fail("dut out", $sformatf("not sent to the home: %s", text));
        return 0;
      end
      if (msg.hdr.dirty != (msg.hdr.msg_type == MSG_SHWB || msg.hdr.msg_type == MSG_PUTM))
        fail("dut out", $sformatf("dirty bit wrong: %s", text));
      if (msg.vnet == VNET_REQ || msg.hdr.msg_type == MSG_PUTM) begin
        if (msg.hdr.tag.cluster != cluster_t'(DUT_NODE))
          fail("dut out", $sformatf("own tag names another cluster: %s", text));
        if (dut_registered && msg.hdr.tag.epoch != dut_epoch)
          fail("dut out", $sformatf("epoch %0d, current %0d: %s", msg.hdr.tag.epoch, dut_epoch, text
               ));
      end
      if (msg.poison && !poison_ok && !reset_poisoned.exists(msg.hdr.addr))
        fail("dut out", $sformatf("poisoned line: %s", text));
      return 1;
    endfunction

  endclass

  function automatic void fail(string where, string what);
    bd_tb_lib::fail(where, what);
  endfunction

  function automatic line_t shadow_store(line_addr_t addr);
    return bd_tb_lib::shadow_store(addr);
  endfunction

  function automatic void shadow_check(line_addr_t addr, line_t line, string who);
    bd_tb_lib::shadow_check(addr, line, who);
  endfunction

  // a poisoned line is counted, and only its clean beats are checked
  function automatic void poison_check(line_addr_t addr, line_t line, logic [BEATS-1:0] poison,
                                       string who);
    line_t expected;
    if (!poison_ok && !reset_poisoned.exists(addr)) begin
      fail(who, $sformatf("%s: poisoned data, beats %b", hex_addr(addr), poison));
      return;
    end
    if (lost.exists(addr)) return;
    expected = make_line(addr, latest_value(addr));
    for (int b = 0; b < BEATS; b++)
    if (!poison[b] && line[b*BEAT_W+:BEAT_W] != expected[b*BEAT_W+:BEAT_W])
      fail(who, $sformatf(
           "%s: clean beat %0d of a poisoned line is not the latest store %0d",
           hex_addr(
               addr
           ),
           b,
           latest_value(
               addr
           )
           ));
  endfunction

  function automatic void shadow_lose_all();
    bd_tb_lib::shadow_lose_all();
  endfunction

  function automatic void set_state(int agent, line_addr_t addr, cl_state_e state);
    bd_tb_lib::set_state(agent, addr, state);
  endfunction

  function automatic string holders(line_addr_t addr);
    return bd_tb_lib::holders(addr);
  endfunction

  function automatic void check_swmr();
    bd_tb_lib::check_swmr();
  endfunction

  function automatic void note_latency(string who, int latency);
    bd_tb_lib::note_latency(who, latency);
  endfunction

  function automatic tb_msg_t corrupt(tb_msg_t msg);
    return bd_tb_lib::corrupt(msg);
  endfunction

  function automatic void inject_fault(tb_msg_t msg);
    bd_tb_lib::inject_fault(msg);
  endfunction

  function automatic void fabric_send(tb_msg_t msg);
    bd_tb_lib::fabric_send(msg);
  endfunction

  function automatic void fabric_inject(tb_msg_t msg);
    bd_tb_lib::fabric_inject(msg);
  endfunction

  function automatic void home_inject(tb_msg_t msg, int fault, int delay);
    bd_tb_lib::home_inject(msg, fault, delay);
  endfunction

  function automatic bit fabric_take(int node, vnet_e vnet, output tb_msg_t msg);
    return bd_tb_lib::fabric_take(node, vnet, msg);
  endfunction

  function automatic int fabric_pending();
    return bd_tb_lib::fabric_pending();
  endfunction

  function automatic int count_sent(msg_type_e msg_type, line_addr_t addr, bit any_addr);
    return bd_tb_lib::count_sent(msg_type, addr, any_addr);
  endfunction

  function automatic bit check_dut_msg(tb_msg_t msg);
    return bd_tb_lib::check_dut_msg(msg);
  endfunction

endpackage
