module bd_l1_model
  import bd_pkg::*;
  import bd_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input int   core,

    output logic                req_valid,
    input  logic                req_ready,
    output logic [         1:0] req_op,
    output logic [TXN_ID_W-1:0] req_id,
    output logic [    PA_W-1:0] req_addr,

    input  logic                rsp_valid,
    output logic                rsp_ready,
    input  logic [         2:0] rsp_op,
    input  logic [TXN_ID_W-1:0] rsp_id,
    input  logic [    PA_W-1:0] rsp_addr,
    input  logic                rsp_beat,
    input  logic [  BEAT_W-1:0] rsp_data,
    input  logic                rsp_poison,

    input  logic                 snp_valid,
    output logic                 snp_ready,
    input  logic                 snp_op,
    input  logic [     PA_W-1:0] snp_addr,
    input  logic [SNP_TAG_W-1:0] snp_tag,

    output logic                 srsp_valid,
    input  logic                 srsp_ready,
    output logic [          1:0] srsp_op,
    output logic [ TXN_ID_W-1:0] srsp_id,
    output logic [SNP_TAG_W-1:0] srsp_tag,
    output logic [     PA_W-1:0] srsp_addr,
    output logic                 srsp_beat,
    output logic [   BEAT_W-1:0] srsp_data,
    output logic                 srsp_poison
);

  localparam int NUM_IDS = 1 << TXN_ID_W;
  localparam int FRESH_TAG = 'h10_0000;
  string name;

  typedef struct {
    bit active;
    bit sent;
    bit granted;
    bit late;
    core_req_op_e op;
    line_addr_t addr;
    bit store;
    longint unsigned created;
    longint unsigned handshake;
  } request_t;

  typedef struct {
    cl_state_e state;
    bit wb;
    bit busy;
    line_t data;
    logic [BEATS-1:0] poison;
  } line_entry_t;

  typedef struct {
    core_srsp_op_e op;
    txn_id_t id;
    snp_tag_t tag;
    line_addr_t addr;
    line_t data;
    logic [BEATS-1:0] poison;
    bit raw;
    bit closed;
    bit after_request;
    longint unsigned not_before;
  } srsp_item_t;

  logic req_valid_q;
  logic rsp_ready_q;
  logic snp_ready_q;
  logic srsp_valid_q;

  // no transfer in either direction while the cache is in reset
  assign req_valid  = req_valid_q && rst_n;
  assign rsp_ready  = rsp_ready_q && rst_n;
  assign snp_ready  = snp_ready_q && rst_n;
  assign srsp_valid = srsp_valid_q && rst_n;

  request_t requests[NUM_IDS];
  line_entry_t lines[line_addr_t];
  int send_queue[$];
  srsp_item_t srsp_queue[$];
  srsp_item_t held_acks[$];

  bit req_shown;
  int req_current;
  bit srsp_shown;
  bit srsp_second;
  bit rsp_half;
  core_rsp_op_e rsp_first_op;
  txn_id_t rsp_first_id;
  line_addr_t rsp_first_addr;
  beat_t rsp_first_data;
  logic rsp_first_poison;
  int rsp_first_latency;
  int snp_stall;
  int reuse_id = -1;
  bit ack_waiting[NUM_IDS];
  longint unsigned ack_taken[NUM_IDS];

  function automatic line_entry_t line_of(line_addr_t addr);
    line_entry_t entry;
    if (lines.exists(addr)) return lines[addr];
    entry.state = CL_I;
    entry.wb = 0;
    entry.busy = 0;
    entry.data = '0;
    entry.poison = '0;
    return entry;
  endfunction

  function automatic void put_line(line_addr_t addr, line_entry_t entry);
    if (entry.state == CL_I && !entry.wb && !entry.busy) lines.delete(addr);
    else lines[addr] = entry;
  endfunction

  function automatic void change_state(line_addr_t addr, cl_state_e state);
    line_entry_t entry;
    entry = line_of(addr);
    note(name, $sformatf("%s %s -> %s", hex_addr(addr), entry.state.name(), state.name()));
    entry.state = state;
    put_line(addr, entry);
    set_state(core, addr, state);
  endfunction

  function automatic srsp_item_t srsp_item(core_srsp_op_e op, txn_id_t id, snp_tag_t tag,
                                           line_addr_t addr, line_t data,
                                           logic [BEATS-1:0] poison);
    srsp_item_t item;
    item.op = op;
    item.id = id;
    item.tag = tag;
    item.addr = addr;
    item.data = data;
    item.poison = poison;
    item.raw = 0;
    item.closed = 0;
    item.after_request = 0;
    item.not_before = 0;
    return item;
  endfunction

  function automatic void push_srsp(core_srsp_op_e op, txn_id_t id, snp_tag_t tag, line_addr_t addr,
                                    line_t data, logic [BEATS-1:0] poison);
    srsp_queue.push_back(srsp_item(op, id, tag, addr, data, poison));
  endfunction

  function automatic int free_id();
    int free[$];
    if (reuse_id >= 0 && !requests[reuse_id].active) return reuse_id;
    if (l1_id_pick[core] >= 0) return requests[l1_id_pick[core]].active ? -1 : l1_id_pick[core];
    for (int i = 0; i < NUM_IDS; i++) if (!requests[i].active) free.push_back(i);
    if (free.size() == 0) return -1;
    return free[rnd(free.size())];
  endfunction

  function automatic bit issue(core_req_op_e op, line_addr_t addr, bit store);
    int id;
    line_entry_t entry;
    id = free_id();
    if (id < 0) return 0;
    note(name, $sformatf("%s %s id %0d", hex_addr(addr), op.name(), id));
    requests[id].active = 1;
    requests[id].sent = 0;
    requests[id].granted = 0;
    requests[id].late = 0;
    requests[id].op = op;
    requests[id].addr = addr;
    requests[id].store = store;
    requests[id].created = cycle;
    entry = line_of(addr);
    entry.busy = 1;
    put_line(addr, entry);
    send_queue.push_back(id);
    l1_busy[core]++;
    return 1;
  endfunction

  // dirty lines are written back, clean ones dropped silently
  function automatic void evict(line_addr_t addr);
    line_entry_t entry;
    entry = line_of(addr);
    if (entry.state == CL_M) begin
      note(name, $sformatf("%s WbData", hex_addr(addr)));
      push_srsp(SRSP_WBDATA, '0, '0, addr, entry.data, entry.poison);
      entry.wb = 1;
      put_line(addr, entry);
      l1_wb[core]++;
    end
    if (entry.state != CL_I) change_state(addr, CL_I);
  endfunction

  // one load, store or eviction; returns 0 when it has to wait
  function automatic bit act(cmd_kind_e kind, line_addr_t addr);
    line_entry_t entry;
    entry = line_of(addr);
    if (entry.busy || entry.wb) return 0;
    case (kind)
      CMD_LOAD: begin
        if (entry.state != CL_I) begin
          if (entry.poison != 0) poison_check(addr, entry.data, entry.poison, name);
          else shadow_check(addr, entry.data, name);
          return 1;
        end
        return issue(REQ_RDS, addr, 0);
      end
      CMD_STORE: begin
        if (entry.state == CL_E) change_state(addr, CL_M);
        entry = line_of(addr);
        if (entry.state == CL_M) begin
          entry.data   = shadow_store(addr);
          entry.poison = '0;
          put_line(addr, entry);
          note(name, $sformatf("%s store %0d", hex_addr(addr), store_count));
          return 1;
        end
        if (entry.state == CL_S) return issue(REQ_UPG, addr, 1);
        return issue(REQ_RDX, addr, 1);
      end
      default: begin
        evict(addr);
        return 1;
      end
    endcase
  endfunction

  // a grant has arrived
  function automatic void install(core_rsp_op_e op, txn_id_t id, line_addr_t addr, line_t data,
                                  logic [BEATS-1:0] poison, int first_beat);
    line_entry_t entry;
    cl_state_e state;
    rsp_rec_t record;
    bit legal;
    if (!requests[id].active || !requests[id].sent || requests[id].granted) begin
      fail(name, $sformatf("%s with id %0d, which has no request waiting", op.name(), id));
      return;
    end
    if (requests[id].addr != addr) begin
      fail(name, $sformatf(
           "%s id %0d for %s, request was for %s",
           op.name(),
           id,
           hex_addr(
               addr
           ),
           hex_addr(
               requests[id].addr
           )
           ));
      return;
    end
    case (requests[id].op)
      REQ_RDS: legal = op inside {RSP_DATAS, RSP_DATAE};
      REQ_RDX: legal = op == RSP_DATAM;
      default: legal = op inside {RSP_GRANTX, RSP_DATAM};
    endcase
    if (!legal)
      fail(name, $sformatf("%s answers %s for %s", op.name(), requests[id].op.name(), hex_addr(addr)
           ));
    entry = line_of(addr);
    if (op == RSP_GRANTX) begin
      if (entry.state != CL_S)
        fail(name, $sformatf(
             "GrantX for %s, which the core holds in %s", hex_addr(addr), entry.state.name()));
      data   = entry.data;
      poison = entry.poison;
    end else if (poison != 0) l1_poisoned_beats += $countones(poison);
    l1_last_poison[core] = poison;
    if (poison != 0) poison_check(addr, data, poison, name);
    else shadow_check(addr, data, name);
    case (op)
      RSP_DATAS: state = CL_S;
      RSP_DATAE: state = CL_E;
      default:   state = CL_M;
    endcase
    entry.data   = data;
    entry.poison = poison;
    put_line(addr, entry);
    change_state(addr, state);
    note(name, $sformatf("%s %s id %0d", hex_addr(addr), op.name(), id));
    if (requests[id].store) begin
      entry = line_of(addr);
      entry.data = shadow_store(addr);
      entry.poison = '0;
      put_line(addr, entry);
      note(name, $sformatf("%s store %0d", hex_addr(addr), store_count));
    end
    requests[id].granted = 1;
    note_latency(name, int'(cycle - requests[id].created));
    record.addr = addr;
    record.op = op;
    record.first_beat = first_beat;
    l1_rsp_log[core].push_back(record);
    if (first_beat > first_beat_max) first_beat_max = first_beat;
    responses_delivered++;
    if (l1_follow[core].size() > 0 && l1_follow[core][0].granted == addr) begin
      follow(id, addr);
      return;
    end
    push_srsp(SRSP_GRANTACK, id, '0, addr, '0, '0);
    if (l1_mode == MODE_STREAM) begin
      evict(addr);

      // the miss queue offers the next request on this ID together with the GrantAck
      requests[id].active = 0;
      if (l1_ops_left[core] > 0 && may_send()) begin
        reuse_id = id;
        stream_issue();
        reuse_id = -1;
      end
    end
  endfunction

  // The granted request is closed at once, and its GrantAck leaves with the next request on
  // its ID, after it, or after a GrantAck for another line.
  function automatic void follow(txn_id_t id, line_addr_t addr);
    follow_t next;
    srsp_item_t ack;
    next = l1_follow[core].pop_front();
    ack = srsp_item(SRSP_GRANTACK, id, '0, addr, '0, '0);
    ack.closed = 1;
    requests[id].active = 0;
    reuse_id = id;
    if (!issue(next.op, next.addr, next.op != REQ_RDS))
      fail(name, $sformatf("no request on id %0d after the grant for %s", id, hex_addr(addr)));
    reuse_id = -1;
    case (next.when)
      FOLLOW_WITH: srsp_queue.push_back(ack);
      FOLLOW_BEFORE: begin
        ack.after_request = 1;
        held_acks.push_back(ack);
      end
      default: begin
        srsp_item_t wrong;
        wrong = srsp_item(SRSP_GRANTACK, id, '0, next.wrong_addr, '0, '0);
        wrong.raw = 1;
        srsp_queue.push_back(wrong);
        ack.not_before = cycle + longint'(next.ack_delay);
        held_acks.push_back(ack);
      end
    endcase
  endfunction

  function automatic void release_acks();
    for (int i = held_acks.size() - 1; i >= 0; i--)
    if (held_acks[i].after_request ? requests[held_acks[i].id].sent :
            cycle >= held_acks[i].not_before) begin
      srsp_queue.push_back(held_acks[i]);
      held_acks.delete(i);
    end
  endfunction

  function automatic void take_response();
    core_rsp_op_e op;
    line_addr_t   addr;
    line_entry_t  entry;
    op   = core_rsp_op_e'(rsp_op);
    addr = rsp_addr[PA_W-1:LINE_OFFSET_W];
    if ($isunknown(rsp_poison)) fail(name, $sformatf("%s with unknown poison", op.name()));
    if (rsp_addr[LINE_OFFSET_W-1:0] != 0)
      fail(name, $sformatf("response address %h has offset bits set", rsp_addr));
    if (rsp_half && (op != rsp_first_op || rsp_beat != 1'b1)) begin
      fail(name, $sformatf(
           "%s beat %0d between the beats of %s", op.name(), rsp_beat, rsp_first_op.name()));
      rsp_half = 0;
    end
    case (op)
      RSP_WBACK: begin
        if (rsp_beat != 1'b0 || rsp_id != '0) fail(name, "WbAck with beat or id not 0");
        entry = line_of(addr);
        if (!entry.wb) begin
          fail(name, $sformatf("WbAck for %s, which has no write-back", hex_addr(addr)));
          return;
        end
        entry.wb = 0;
        put_line(addr, entry);
        note(name, $sformatf("%s WbAck", hex_addr(addr)));
        l1_wb[core]--;
        wback_delivered++;
      end
      RSP_GRANTX: begin
        if (rsp_beat != 1'b0) fail(name, "GrantX with beat 1");
        install(op, rsp_id, addr, '0, '0, int'(cycle - requests[rsp_id].handshake));
      end
      RSP_DATAS, RSP_DATAE, RSP_DATAM: begin
        if (!rsp_half) begin
          if (rsp_beat != 1'b0) begin
            fail(name, $sformatf("%s beat 1 without beat 0", op.name()));
            return;
          end
          rsp_half = 1;
          rsp_first_op = op;
          rsp_first_id = rsp_id;
          rsp_first_addr = addr;
          rsp_first_data = rsp_data;
          rsp_first_latency = int'(cycle - requests[rsp_id].handshake);
          rsp_first_poison = rsp_poison;
          if (timing_on && dat_shown.exists(addr)) begin
            note_split(SPLIT_DAT, longint'(cycle - dat_shown[addr]));
            dat_shown.delete(addr);
          end
        end else begin
          rsp_half = 0;
          if (rsp_id != rsp_first_id || addr != rsp_first_addr) begin
            fail(name, "beat 1 with another id or address than beat 0");
            return;
          end
          install(op, rsp_id, addr, {rsp_data, rsp_first_data}, {rsp_poison, rsp_first_poison},
                  rsp_first_latency);
        end
      end
      default: fail(name, $sformatf("response opcode %0d", rsp_op));
    endcase
  endfunction

  function automatic void take_snoop();
    line_addr_t addr;
    line_entry_t entry;
    core_srsp_op_e answer;
    addr = snp_addr[PA_W-1:LINE_OFFSET_W];
    if (snp_addr[LINE_OFFSET_W-1:0] != 0)
      fail(name, $sformatf("snoop address %h has offset bits set", snp_addr));
    for (int i = 0; i < NUM_IDS; i++)
    if (requests[i].active && requests[i].granted && requests[i].addr == addr)
      fail(name, $sformatf("snoop for %s before its GrantAck was sent", hex_addr(addr)));
    if (rsp_half && rsp_first_addr == addr)
      fail(name, $sformatf("snoop for %s between the beats of its data", hex_addr(addr)));
    foreach (srsp_queue[i])
    if (srsp_queue[i].closed && srsp_queue[i].addr == addr)
      fail(name, $sformatf("snoop for %s before its GrantAck was sent", hex_addr(addr)));
    foreach (held_acks[i])
    if (held_acks[i].addr == addr)
      fail(name, $sformatf("snoop for %s before its GrantAck was sent", hex_addr(addr)));
    if (snp_op == SNP_INV && !snp_tag[SNP_TAG_FWD_BIT])
      for (int i = 0; i < NUM_IDS; i++)
      if (requests[i].active && requests[i].op == REQ_UPG && requests[i].addr == addr &&
            (requests[i].sent || (req_shown && req_current == i)))
        inv_on_upg.push_back('{core, addr, cycle, requests[i].sent ? requests[i].handshake : cycle});
    entry = line_of(addr);
    snoops_taken++;
    note(name, $sformatf("%s %s tag %0d", hex_addr(addr), snp_op ? "SnpInv" : "SnpShared", snp_tag
         ));
    answer = SRSP_SNPACK;
    if (!entry.wb && entry.state == CL_M) answer = SRSP_SNPACKDATA;
    push_srsp(answer, '0, snp_tag, addr, answer == SRSP_SNPACKDATA ? entry.data : '0,
              answer == SRSP_SNPACKDATA ? entry.poison : '0);
    if (entry.state != CL_I) begin
      if (snp_op == SNP_INV) change_state(addr, CL_I);
      else change_state(addr, CL_S);
    end
  endfunction

  function automatic void srsp_sent();
    srsp_item_t item;
    bit two_beats;
    item = srsp_queue[0];
    two_beats = item.op == SRSP_SNPACKDATA || item.op == SRSP_WBDATA;
    if (two_beats && !srsp_second) begin
      srsp_second = 1;
      return;
    end
    srsp_second = 0;
    void'(srsp_queue.pop_front());
    if (item.raw) begin
      l1_raw_taken[core].push_back(cycle);
      return;
    end
    if (item.op == SRSP_GRANTACK) begin
      line_entry_t entry;
      if (!item.closed && requests[item.id].active && requests[item.id].addr == item.addr)
        requests[item.id].active = 0;
      if (timing_on && requests[item.id].active && requests[item.id].sent)
        note_split(SPLIT_ACK, longint'(requests[item.id].handshake) - longint'(cycle));
      else if (timing_on) begin
        ack_waiting[item.id] = 1;
        ack_taken[item.id]   = cycle;
      end
      entry = line_of(item.addr);
      entry.busy = requests[item.id].active && requests[item.id].addr == item.addr;
      put_line(item.addr, entry);
      l1_busy[core]--;
    end
  endfunction

  function automatic void stream_issue();
    cmd_kind_e kind;
    int tries;
    kind  = chance(stream_rdx_pct) ? CMD_STORE : CMD_LOAD;
    tries = 0;
    while (tries < 4 && !act(kind, stream_addr())) tries++;
    if (tries < 4) l1_ops_left[core]--;
  endfunction

  function automatic line_addr_t stream_addr();
    line_addr_t addr;
    if (stream_pick == PICK_POOL) return pool[rnd(pool.size())];
    if (stream_pick == PICK_FRESH) begin
      fresh_lines++;
      return make_addr(bank_t'(rnd(NUM_BANKS)), set_t'(rnd(NUM_SETS)),
                       tag_t'(FRESH_TAG + fresh_lines));
    end
    if (pool.size() == 0) begin
      addr = stream_next[core];
      stream_next[core] = stream_next[core] + 1;
      return addr;
    end
    addr = pool[(rnd(pool.size()/NUM_CORES)*NUM_CORES+core)%pool.size()];
    return addr;
  endfunction

  // an early request waits on the port for the first cycle it opens
  function automatic bit may_send();
    return req_open || l1_eager || (l1_early && cluster_acked);
  endfunction

  function automatic void generate_work();
    if (!may_send()) return;
    case (l1_mode)
      MODE_DIRECTED: begin
        if (l1_cmd[core].size() > 0)
          if (act(l1_cmd[core][0].kind, l1_cmd[core][0].addr)) void'(l1_cmd[core].pop_front());
      end
      MODE_RANDOM: begin
        if (l1_ops_left[core] > 0 && chance(l1_issue_pct)) begin
          cmd_kind_e kind;
          int pick;
          pick = rnd(100);
          if (pick < l1_evict_pct) kind = CMD_EVICT;
          else if (pick < l1_evict_pct + l1_store_pct) kind = CMD_STORE;
          else kind = CMD_LOAD;
          if (act(kind, pool[rnd(pool.size())])) l1_ops_left[core]--;
        end
      end
      default: begin
        if (l1_ops_left[core] > 0 && send_queue.size() == 0 && free_id() >= 0) stream_issue();
      end
    endcase
  endfunction

  function automatic void watchdog();
    for (int i = 0; i < NUM_IDS; i++)
    if (requests[i].active && !requests[i].granted && !requests[i].late &&
          cycle - requests[i].created > longint'(req_bound)) begin
      requests[i].late = 1;
      fail(name, $sformatf(
           "%s id %0d for %s outstanding over %0d cycles",
           requests[i].op.name(),
           i,
           hex_addr(
               requests[i].addr
           ),
           req_bound
           ));
    end
  endfunction

  function automatic void clear_all();
    foreach (lines[addr]) if (lines[addr].state != CL_I) set_state(core, addr, CL_I);
    lines.delete();
    for (int i = 0; i < NUM_IDS; i++) begin
      requests[i].active = 0;
      requests[i].sent = 0;
      requests[i].granted = 0;
    end
    send_queue.delete();
    srsp_queue.delete();
    held_acks.delete();
    l1_busy[core] = 0;
    l1_wb[core] = 0;
    req_shown = 0;
    ack_waiting = '{default: 0};
    srsp_shown = 0;
    srsp_second = 0;
    rsp_half = 0;
    snp_stall = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      name = $sformatf("l1_%0d", core);
      clear_all();
      req_valid_q  <= 1'b0;
      rsp_ready_q  <= 1'b0;
      snp_ready_q  <= 1'b0;
      srsp_valid_q <= 1'b0;
    end else begin
      // handshakes of the last cycle
      if (req_shown && req_ready && req_current < 0) begin
        l1_raw_taken[core].push_back(cycle);
        req_shown = 0;
      end
      if (req_shown && req_ready) begin
        requests[req_current].sent = 1;
        requests[req_current].handshake = cycle;
        req_shown = 0;
        if (timing_on) begin
          core_req_taken[requests[req_current].addr] = cycle;
          if (ack_waiting[req_current]) note_split(SPLIT_ACK, longint'(cycle - ack_taken[req_current]));
          ack_waiting[req_current] = 0;
        end
      end
      if (rsp_valid && rsp_ready) take_response();
      if (snp_valid && snp_ready) take_snoop();
      if (srsp_shown && srsp_ready) begin
        srsp_sent();
        srsp_shown = 0;
      end

      generate_work();
      watchdog();

      // raw messages
      if (l1_raw[core].size() > 0 && l1_raw[core][0].srsp) begin
        srsp_item_t item;
        item = srsp_item(core_srsp_op_e'(l1_raw[core][0].op), l1_raw[core][0].id,
                         l1_raw[core][0].tag, l1_raw[core][0].addr, '0, '0);
        item.raw = 1;
        srsp_queue.push_back(item);
        void'(l1_raw[core].pop_front());
      end else if (!req_shown && l1_raw[core].size() > 0 && may_send()) begin
        req_current = -1;
        req_shown   = 1;
        req_op   <= l1_raw[core][0].op;
        req_id   <= l1_raw[core][0].id;
        req_addr <= {l1_raw[core][0].addr, 6'd0};
        void'(l1_raw[core].pop_front());
      end

      // request
      if (!req_shown && send_queue.size() > 0 && may_send() && (l1_mode == MODE_STREAM || !chance(
              in_gap_pct
          ))) begin
        req_current = send_queue.pop_front();
        req_shown   = 1;
        req_op   <= requests[req_current].op;
        req_id   <= txn_id_t'(req_current);
        req_addr <= {requests[req_current].addr, 6'(rnd(64))};
      end
      req_valid_q <= req_shown;

      // snoop response and write-back
      release_acks();
      if (!srsp_shown && srsp_queue.size() > 0 && !srsp_hold[core] && !chance(srsp_gap_pct)) begin
        srsp_shown = 1;
        srsp_op <= srsp_queue[0].op;
        srsp_id <= srsp_queue[0].id;
        srsp_tag <= srsp_queue[0].tag;
        srsp_addr <= {srsp_queue[0].addr, 6'd0};
        srsp_beat <= srsp_second;
        srsp_data <= srsp_second ? srsp_queue[0].data[BEAT_W+:BEAT_W] :
            srsp_queue[0].data[0+:BEAT_W];
        srsp_poison <= srsp_queue[0].poison[srsp_second];
      end
      srsp_valid_q <= srsp_shown;

      // ready with bounded stalls
      rsp_ready_q  <= !chance(rsp_stall_pct) && !rsp_hold[core];
      if (snp_hold[core]) snp_ready_q <= 1'b0;
      else if (snp_stall < 8 && chance(snp_stall_pct)) begin
        snp_stall++;
        snp_ready_q <= 1'b0;
      end else begin
        snp_stall = 0;
        snp_ready_q <= 1'b1;
      end
    end
  end

endmodule
