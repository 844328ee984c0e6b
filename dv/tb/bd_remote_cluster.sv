module bd_remote_cluster
  import bd_pkg::*;
  import bd_tb_pkg::*;
#(
    parameter int NODE = 1
) (
    input logic clk,
    input logic por_n
);

  localparam int AGENT = NUM_CORES + NODE - 1;
  localparam int INDEX = NODE - 1;
  localparam int NUM_ENTRIES = 8;
  localparam int NUM_WB = 4;
  localparam int BACKOFF_START = 16;
  localparam int ESCALATE_AT = 4;
  localparam string NAME = $sformatf("cluster%0d", NODE);

  typedef struct {
    bit active;
    bit waiting;
    bit late;
    longint unsigned retry_at;
    msg_type_e kind;
    bit store;
    line_addr_t addr;
    logic [GEN_W-1:0] gen;
    logic [ATTEMPT_W-1:0] attempt;
    bit escalated;
    longint unsigned created;
  } entry_t;

  typedef struct {
    cl_state_e state;
    line_t data;
    bit poison;
    bit busy;
    int wb;
  } line_entry_t;

  typedef struct {
    bit active;
    line_addr_t addr;
    line_t data;
    bit poison;
    logic [GEN_W-1:0] gen;
  } wb_entry_t;

  typedef struct {
    longint unsigned due;
    tb_msg_t msg;
  } delayed_t;

  entry_t entries[NUM_ENTRIES];
  wb_entry_t wbs[NUM_WB];
  line_entry_t lines[line_addr_t];
  delayed_t delayed[$];
  bit reset_sent;
  bit reset_done;

  function automatic line_entry_t line_of(line_addr_t addr);
    line_entry_t entry;
    if (lines.exists(addr)) return lines[addr];
    entry.state = CL_I;
    entry.data = '0;
    entry.poison = 0;
    entry.busy = 0;
    entry.wb = -1;
    return entry;
  endfunction

  function automatic void put_line(line_addr_t addr, line_entry_t entry);
    if (entry.state == CL_I && !entry.busy && entry.wb < 0) lines.delete(addr);
    else lines[addr] = entry;
  endfunction

  function automatic void change_state(line_addr_t addr, cl_state_e state);
    line_entry_t entry;
    entry = line_of(addr);
    note(NAME, $sformatf("%s %s -> %s", hex_addr(addr), entry.state.name(), state.name()));
    entry.state = state;
    put_line(addr, entry);
    set_state(AGENT, addr, state);
  endfunction

  function automatic req_tag_t entry_tag(int index);
    req_tag_t tag;
    tag.cluster = cluster_t'(NODE);
    tag.epoch = '0;
    tag.entry = RAC_W'(index);
    tag.gen = entries[index].gen;
    tag.attempt = entries[index].attempt;
    tag.escalated = entries[index].escalated;
    return tag;
  endfunction

  function automatic void send_request(int index);
    fabric_send(make_msg(entries[index].kind, NODE, HOME_NODE, entries[index].addr, entry_tag(index)
                ));
    entries[index].waiting = 1;
  endfunction

  function automatic bit issue(msg_type_e kind, line_addr_t addr, bit store);
    int free[$];
    int index;
    line_entry_t entry;
    for (int i = 0; i < NUM_ENTRIES; i++) if (!entries[i].active) free.push_back(i);
    if (free.size() == 0) return 0;
    index = free[rnd(free.size())];
    entries[index].active = 1;
    entries[index].late = 0;
    entries[index].kind = kind;
    entries[index].store = store;
    entries[index].addr = addr;
    entries[index].gen++;
    entries[index].attempt = '0;
    entries[index].escalated = 0;
    entries[index].created = cycle;
    entry = line_of(addr);
    entry.busy = 1;
    put_line(addr, entry);
    rc_busy[INDEX]++;
    send_request(index);
    return 1;
  endfunction

  function automatic bit act(cmd_kind_e kind, line_addr_t addr);
    line_entry_t entry;
    entry = line_of(addr);
    if (entry.busy || entry.wb >= 0) return 0;
    case (kind)
      CMD_LOAD: begin
        if (entry.state != CL_I) begin
          if (entry.poison) poison_check(addr, entry.data, '1, NAME);
          else shadow_check(addr, entry.data, NAME);
          return 1;
        end
        return issue(MSG_GETS, addr, 0);
      end
      CMD_STORE: begin
        if (entry.state == CL_E) change_state(addr, CL_M);
        entry = line_of(addr);
        if (entry.state == CL_M) begin
          entry.data   = shadow_store(addr);
          entry.poison = 0;
          put_line(addr, entry);
          note(NAME, $sformatf("%s store %0d", hex_addr(addr), store_count));
          return 1;
        end
        return issue(entry.state == CL_S ? MSG_UPG : MSG_GETX, addr, 1);
      end
      default: begin
        if (entry.state == CL_M) begin
          int free[$];
          int slot;
          tb_msg_t msg;
          req_tag_t tag;
          for (int i = 0; i < NUM_WB; i++) if (!wbs[i].active) free.push_back(i);
          if (free.size() == 0) return 0;
          slot = free[rnd(free.size())];
          wbs[slot].active = 1;
          wbs[slot].addr = addr;
          wbs[slot].data = entry.data;
          wbs[slot].poison = entry.poison;
          wbs[slot].gen++;
          tag = '0;
          tag.cluster = cluster_t'(NODE);
          tag.entry = RAC_W'(slot);
          tag.gen = wbs[slot].gen;
          msg = make_msg(MSG_PUTM, NODE, HOME_NODE, addr, tag);
          msg.data = entry.data;
          msg.poison = entry.poison;
          fabric_send(msg);
          entry.wb = slot;
          put_line(addr, entry);
          rc_busy[INDEX]++;
        end
        if (entry.state != CL_I) change_state(addr, CL_I);
        return 1;
      end
    endcase
  endfunction

  function automatic void answer_forward(tb_msg_t msg);
    line_entry_t entry;
    line_addr_t addr;
    tb_msg_t reply;
    int requester;
    bit from_wb;
    line_t data;
    bit poison;
    cl_state_e state;
    addr = msg.hdr.addr;
    requester = int'(msg.hdr.tag.cluster);
    entry = line_of(addr);
    from_wb = entry.wb >= 0;
    state = entry.state;
    data = from_wb ? wbs[entry.wb].data : entry.data;
    poison = from_wb ? wbs[entry.wb].poison : entry.poison;
    if (msg.hdr.dst_epoch != '0) fail(NAME, $sformatf("forward with epoch: %s", msg_text(msg)));
    case (msg.hdr.msg_type)
      MSG_INV: begin
        if (!from_wb && state inside {CL_E, CL_M}) begin
          fail(NAME, $sformatf("Inv for a line held %s", state.name()));
          return;
        end
        if (state == CL_S) change_state(addr, CL_I);
        fabric_send(make_msg(MSG_INVACK, NODE, HOME_NODE, addr, msg.hdr.tag));
      end
      MSG_FWDGETS, MSG_FWDGETX: begin
        if (state == CL_S && !from_wb) begin
          fail(NAME, $sformatf("%s for a line held S", msg.hdr.msg_type.name()));
          return;
        end
        if (state == CL_I && !from_wb) begin
          fabric_send(make_msg(MSG_NACKSD, NODE, HOME_NODE, addr, msg.hdr.tag));
          return;
        end
        reply = make_msg(MSG_DATA, NODE, requester, addr, msg.hdr.tag);
        reply.data = data;
        reply.poison = poison;
        if (msg.hdr.msg_type == MSG_FWDGETS) begin
          reply.hdr.grant = GRANT_S;
          fabric_send(reply);
          if (from_wb || state == CL_M) begin
            reply = make_msg(MSG_SHWB, NODE, HOME_NODE, addr, msg.hdr.tag);
            reply.data = data;
            reply.poison = poison;
            fabric_send(reply);
          end else fabric_send(make_msg(MSG_SHACK, NODE, HOME_NODE, addr, msg.hdr.tag));
          if (!from_wb) change_state(addr, CL_S);
        end else begin
          reply.hdr.grant = (from_wb || state == CL_M) ? GRANT_M : GRANT_E;
          fabric_send(reply);
          fabric_send(make_msg(MSG_FWDACK, NODE, HOME_NODE, addr, msg.hdr.tag));
          if (!from_wb) change_state(addr, CL_I);
        end
      end
      default: fail(NAME, $sformatf("not a forward: %s", msg_text(msg)));
    endcase
  endfunction

  // Data, GrantX or Nack for one of the entries
  function automatic void take_answer(tb_msg_t msg);
    int index;
    line_entry_t entry;
    line_addr_t addr;
    bit legal;
    tb_msg_t unblock;
    index = int'(msg.hdr.tag.entry);
    addr  = msg.hdr.addr;
    if (index >= NUM_ENTRIES || msg.hdr.tag.cluster != cluster_t'(NODE) ||
        !entries[index].active || !entries[index].waiting || entries[index].gen != msg.hdr.tag.gen
        || entries[index].attempt != msg.hdr.tag.attempt || entries[index].addr != addr) begin
      // after a cache reset of the DUT the home may serve a request twice
      if (!dut_was_reset) fail(NAME, $sformatf("answer matches no request: %s", msg_text(msg)));
      return;
    end
    entries[index].waiting = 0;
    if (msg.hdr.msg_type == MSG_NACK) begin
      int window;
      entries[index].attempt++;
      if (entries[index].attempt >= ESCALATE_AT) entries[index].escalated = 1;
      window = entries[index].escalated ? BACKOFF_START :
          BACKOFF_START << (entries[index].attempt > 4 ? 4 : entries[index].attempt);
      if (window > BACKOFF_CAP) window = BACKOFF_CAP;
      entries[index].retry_at = cycle + 1 + longint'(rnd(window));
      return;
    end
    entry = line_of(addr);
    if (msg.hdr.msg_type == MSG_GRANTX) begin
      legal = entries[index].kind == MSG_UPG && entry.state == CL_S;
      if (legal && entry.poison) poison_check(addr, entry.data, '1, NAME);
      else if (legal) shadow_check(addr, entry.data, NAME);
      change_state(addr, CL_M);
    end else begin
      case (entries[index].kind)
        MSG_GETS: legal = msg.hdr.grant inside {GRANT_S, GRANT_E};
        default:  legal = msg.hdr.grant inside {GRANT_E, GRANT_M};
      endcase
      if (msg.poison) begin
        remote_poisoned_lines++;
        poison_check(addr, msg.data, '1, NAME);
      end else shadow_check(addr, msg.data, NAME);
      entry.data   = msg.data;
      entry.poison = msg.poison;
      put_line(addr, entry);
      change_state(addr, msg.hdr.grant == GRANT_S ? CL_S : msg.hdr.grant == GRANT_E ? CL_E : CL_M);
    end
    if (!legal)
      fail(NAME, $sformatf(
           "%s does not answer %s: %s",
           msg.hdr.msg_type.name(),
           entries[index].kind.name(),
           msg_text(
               msg
           )
           ));
    if (entries[index].store) begin
      if (line_of(addr).state == CL_E) change_state(addr, CL_M);
      entry = line_of(addr);
      entry.data = shadow_store(addr);
      entry.poison = 0;
      put_line(addr, entry);
      note(NAME, $sformatf("%s store %0d", hex_addr(addr), store_count));
    end
    note_latency(NAME, int'(cycle - entries[index].created));
    unblock = make_msg(MSG_UNBLOCK, NODE, HOME_NODE, addr, msg.hdr.tag);
    if (remote_unblock_delay > 0) begin
      delayed_t item;
      item.due = cycle + longint'(remote_unblock_delay);
      item.msg = unblock;
      delayed.push_back(item);
    end else fabric_send(unblock);
    entries[index].active = 0;
    entry = line_of(addr);
    entry.busy = 0;
    put_line(addr, entry);
    rc_busy[INDEX]--;
  endfunction

  function automatic void take_wback(tb_msg_t msg);
    int slot;
    line_entry_t entry;
    slot = int'(msg.hdr.tag.entry);
    if (slot >= NUM_WB || !wbs[slot].active || wbs[slot].gen != msg.hdr.tag.gen ||
        wbs[slot].addr != msg.hdr.addr) begin
      fail(NAME, $sformatf("WbAck matches no PutM: %s", msg_text(msg)));
      return;
    end
    wbs[slot].active = 0;
    entry = line_of(msg.hdr.addr);
    entry.wb = -1;
    put_line(msg.hdr.addr, entry);
    rc_busy[INDEX]--;
  endfunction

  function automatic void take(tb_msg_t msg);
    if (msg.crc != msg_crc(msg)) begin
      fail(NAME, $sformatf("bad CRC: %s", msg_text(msg)));
      return;
    end
    case (msg.hdr.msg_type)
      MSG_FWDGETS, MSG_FWDGETX, MSG_INV: answer_forward(msg);
      MSG_DATA, MSG_GRANTX, MSG_NACK: take_answer(msg);
      MSG_WBACK: take_wback(msg);
      MSG_CLRESETACK: reset_done = 1;
      default: fail(NAME, $sformatf("unexpected message: %s", msg_text(msg)));
    endcase
  endfunction

  function automatic void generate_work();
    case (rc_mode)
      MODE_DIRECTED: begin
        if (rc_cmd[INDEX].size() > 0)
          if (act(rc_cmd[INDEX][0].kind, rc_cmd[INDEX][0].addr)) void'(rc_cmd[INDEX].pop_front());
      end
      MODE_RANDOM: begin
        if (rc_ops_left[INDEX] > 0 && pool.size() > 0 && chance(rc_issue_pct)) begin
          int pick;
          cmd_kind_e kind;
          pick = rnd(100);
          if (pick < rc_evict_pct) kind = CMD_EVICT;
          else if (pick < rc_evict_pct + rc_store_pct) kind = CMD_STORE;
          else kind = CMD_LOAD;
          if (act(kind, pool[rnd(pool.size())])) rc_ops_left[INDEX]--;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic bit next_message(output tb_msg_t msg);
    if (fabric_take(NODE, VNET_FWD, msg)) return 1;
    if (fabric_take(NODE, VNET_RSP, msg)) return 1;
    return fabric_take(NODE, VNET_DAT, msg);
  endfunction

  always @(posedge clk) begin
    if (!por_n) begin
      foreach (lines[addr]) if (lines[addr].state != CL_I) set_state(AGENT, addr, CL_I);
      lines.delete();
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        entries[i].active = 0;
        entries[i].waiting = 0;
        entries[i].gen = '0;
      end
      for (int i = 0; i < NUM_WB; i++) begin
        wbs[i].active = 0;
        wbs[i].gen = '0;
      end
      delayed.delete();
      rc_busy[INDEX] = 0;
      reset_sent = 0;
      reset_done = 0;
    end else begin
      tb_msg_t msg;
      if (!reset_sent) begin
        tb_msg_t  reset_msg;
        req_tag_t tag;
        tag = '0;
        tag.cluster = cluster_t'(NODE);
        reset_msg = make_msg(MSG_CLRESET, NODE, HOME_NODE, '0, tag);
        fabric_send(reset_msg);
        reset_sent = 1;
      end
      while (next_message(msg)) take(msg);
      while (delayed.size() > 0 && delayed[0].due <= cycle) fabric_send(delayed.pop_front().msg);
      if (reset_done) begin
        for (int i = 0; i < NUM_ENTRIES; i++) begin
          if (entries[i].active && !entries[i].waiting && entries[i].retry_at <= cycle)
            send_request(i);
          if (entries[i].active && !entries[i].late &&
              cycle - entries[i].created > longint'(req_bound)) begin
            entries[i].late = 1;
            fail(NAME, $sformatf(
                 "%s for %s outstanding over %0d cycles",
                 entries[i].kind.name(),
                 hex_addr(
                     entries[i].addr
                 ),
                 req_bound
                 ));
          end
        end
        generate_work();
      end
    end
  end

endmodule
