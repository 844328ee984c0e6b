module bd_home_model
  import bd_pkg::*;
  import bd_tb_pkg::*;
(
    input logic clk,
    input logic por_n
);

  localparam int HOME = 8;
  localparam int PER_CYCLE = 24;
  localparam int NUM_ENTRIES = 1 << RAC_W;
  localparam int NUM_GENS = 1 << GEN_W;
  localparam logic [ATTEMPT_W-1:0] LAST_ATTEMPT = '1;

  typedef struct {
    bit busy;
    int requester;
    req_tag_t tag;
    msg_type_e kind;
    int fwd_target;
    msg_type_e fwd_type;
    bit fwd_answered;
    bit fwd_data;
    bit fwd_shared;
    logic [NUM_CLUSTERS-1:0] inv_wait;
    bit granted;
    grant_e grant;
    bit unblocked;
    bit putm_from_requester;
    bit requester_gone;
    bit fwd_moved;
    bit lost;
    bit written;
    longint unsigned opened;
  } txn_t;

  typedef struct {
    int owner;
    logic [NUM_CLUSTERS-1:0] sharers;
    line_t data;
    bit poison;
    bit reserved;
    int reserve_cluster;
    logic [RAC_W-1:0] reserve_entry;
    txn_t txn;
  } home_line_t;

  typedef struct {
    logic [SEQ_W-1:0] seq;
    line_addr_t addr;
    req_tag_t tag;
  } fwd_record_t;

  home_line_t lines[line_addr_t];
  line_addr_t open_lines[$];

  bit registered[NUM_CLUSTERS];
  epoch_t epoch[NUM_CLUSTERS];
  // the one tag each requester entry may send next
  typedef enum int {
    NEXT_ANY_GEN,
    NEXT_TAG,
    NEXT_NONE
  } next_e;

  next_e req_next[NUM_CLUSTERS][NUM_ENTRIES];
  logic [GEN_W-1:0] req_gen[NUM_CLUSTERS][NUM_ENTRIES];
  logic [ATTEMPT_W-1:0] req_attempt[NUM_CLUSTERS][NUM_ENTRIES];
  longint unsigned req_opened[NUM_CLUSTERS][NUM_ENTRIES][NUM_GENS];
  next_e putm_next[NUM_CLUSTERS][NUM_ENTRIES];
  logic [GEN_W-1:0] putm_gen[NUM_CLUSTERS][NUM_ENTRIES];
  longint unsigned putm_taken[NUM_CLUSTERS][NUM_ENTRIES][NUM_GENS];

  // requests taken but not yet answered, and WbAcks held back
  tb_msg_t parked[$];
  tb_msg_t held_wback[$];
  longint unsigned held_until[$];
  logic [SEQ_W-1:0] next_seq[NUM_CLUSTERS];
  fwd_record_t fwd_out[NUM_CLUSTERS][$];
  tb_msg_t fwd_hold[NUM_CLUSTERS][$];

  function automatic txn_t idle_txn();
    txn_t txn;
    txn.busy = 0;
    txn.requester = 0;
    txn.tag = '0;
    txn.kind = MSG_NONE;
    txn.fwd_target = -1;
    txn.fwd_type = MSG_NONE;
    txn.fwd_answered = 0;
    txn.fwd_data = 0;
    txn.fwd_shared = 0;
    txn.inv_wait = '0;
    txn.granted = 0;
    txn.grant = GRANT_NONE;
    txn.unblocked = 0;
    txn.putm_from_requester = 0;
    txn.requester_gone = 0;
    txn.fwd_moved = 0;
    txn.lost = 0;
    txn.written = 0;
    txn.opened = 0;
    return txn;
  endfunction

  function automatic home_line_t line_of(line_addr_t addr);
    home_line_t entry;
    if (lines.exists(addr)) return lines[addr];
    entry.owner = -1;
    entry.sharers = '0;
    entry.data = make_line(addr, 0);
    entry.poison = 0;
    entry.reserved = 0;
    entry.reserve_cluster = 0;
    entry.reserve_entry = '0;
    entry.txn = idle_txn();
    return entry;
  endfunction

  // the DUT may legally send stale messages only after its own cache reset
  function automatic void drop(tb_msg_t msg, string why);
    home_dropped++;
    if (msg.fault != 0) begin
      home_faults_dropped++;
      note("home", $sformatf("dropped copy (%s): %s", why, msg_text(msg)));
      return;
    end
    if (msg.hdr.src == DUT_NODE && !dut_was_reset)
      fail("home", $sformatf("dropped (%s): %s", why, msg_text(msg)));
  endfunction

  function automatic void forget_tags(int cluster);
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      req_next[cluster][e]  = NEXT_ANY_GEN;
      putm_next[cluster][e] = NEXT_ANY_GEN;
      for (int g = 0; g < NUM_GENS; g++) begin
        req_opened[cluster][e][g] = 0;
        putm_taken[cluster][e][g] = 0;
      end
    end
  endfunction

  function automatic bit expected_tag(next_e next, logic [GEN_W-1:0] gen,
                                      logic [ATTEMPT_W-1:0] attempt, req_tag_t tag);
    case (next)
      NEXT_ANY_GEN: return tag.attempt == 0;
      NEXT_TAG: return tag.gen == gen && tag.attempt == attempt;
      default: return 0;
    endcase
  endfunction

  // A generation number comes back after NUM_GENS uses. Its next use may start only once
  // every copy of its last use has arrived.
  function automatic bit wrap_safe(longint unsigned last_use);
    return last_use == 0 || cycle > last_use + longint'(FABRIC_LIFETIME);
  endfunction

  function automatic void send(msg_type_e msg_type, int dst, line_addr_t addr, req_tag_t tag);
    fabric_send(make_msg(msg_type, HOME, dst, addr, tag));
  endfunction

  function automatic void send_data(ref home_line_t entry, input line_addr_t addr, grant_e grant);
    tb_msg_t msg;
    msg = make_msg(MSG_DATA, HOME, entry.txn.requester, addr, entry.txn.tag);
    msg.hdr.grant = grant;
    msg.data = entry.data;
    msg.poison = entry.poison;
    fabric_send(msg);
    entry.txn.granted = 1;
    entry.txn.grant   = grant;
  endfunction

  // the line's data was lost with a reset cluster
  function automatic void poison_lost(ref home_line_t entry, input line_addr_t addr);
    entry.poison = 1;
    reset_poisoned[addr] = 1;
    home_reset_poisoned++;
    note("home", $sformatf("%s poisoned by a cluster reset", hex_addr(addr)));
  endfunction

  // An open transaction poisons the line only when it ends, because an owner that has
  // not yet seen its forward can still store. The line is listed at once, since the
  // requester may be served the poisoned line before then. A PutM that wrote memory
  // since the ClusterReset keeps the line.
  function automatic void lose_line(ref home_line_t entry, input line_addr_t addr);
    if (!entry.txn.busy) begin
      poison_lost(entry, addr);
      return;
    end
    if (entry.txn.written) return;
    entry.txn.lost = 1;
    reset_poisoned[addr] = 1;
  endfunction

  function automatic void send_lost_data(ref home_line_t entry, input line_addr_t addr,
                                         grant_e grant);
    tb_msg_t msg;
    msg = make_msg(MSG_DATA, HOME, entry.txn.requester, addr, entry.txn.tag);
    msg.hdr.grant = grant;
    msg.data = entry.data;
    msg.poison = 1;
    fabric_send(msg);
    entry.txn.granted = 1;
    entry.txn.grant   = grant;
    // poisoned even when a PutM has written memory since, so it is expected for the line
    reset_poisoned[addr] = 1;
  endfunction

  // forwards are numbered per destination and held while the window is full
  function automatic void release_forwards(int cluster);
    while (fwd_hold[cluster].size() > 0) begin
      tb_msg_t msg;
      fwd_record_t record;
      if (fwd_out[cluster].size() > 0 &&
          SEQ_W'(next_seq[cluster] - fwd_out[cluster][0].seq) >= FWD_WINDOW)
        break;
      msg = fwd_hold[cluster].pop_front();
      msg.hdr.seq = next_seq[cluster];
      msg.hdr.dst_epoch = epoch[cluster];
      record.seq = next_seq[cluster];
      record.addr = msg.hdr.addr;
      record.tag = msg.hdr.tag;
      fwd_out[cluster].push_back(record);
      next_seq[cluster]++;
      fabric_send(msg);
    end
  endfunction

  function automatic void forward(msg_type_e msg_type, int cluster, line_addr_t addr,
                                  req_tag_t tag);
    fwd_hold[cluster].push_back(make_msg(msg_type, HOME, cluster, addr, tag));
    release_forwards(cluster);
  endfunction

  function automatic bit forward_answered(int cluster, line_addr_t addr, req_tag_t tag);
    for (int i = 0; i < fwd_out[cluster].size(); i++)
    if (fwd_out[cluster][i].addr == addr && fwd_out[cluster][i].tag == tag) begin
      fwd_out[cluster].delete(i);
      return 1;
    end
    for (int i = 0; i < fwd_hold[cluster].size(); i++)
    if (fwd_hold[cluster][i].hdr.addr == addr && fwd_hold[cluster][i].hdr.tag == tag)
      fail("home", "answer to a forward that was never sent");
    return 0;
  endfunction

  function automatic void grant_after_invalidation(ref home_line_t entry, input line_addr_t addr);
    if (entry.txn.granted || entry.txn.requester_gone || entry.txn.inv_wait != 0) return;
    if (entry.txn.kind == MSG_UPG) begin
      send(MSG_GRANTX, entry.txn.requester, addr, entry.txn.tag);
      entry.txn.granted = 1;
      entry.txn.grant   = GRANT_M;
    end else send_data(entry, addr, GRANT_M);
  endfunction

  function automatic void invalidate_others(ref home_line_t entry, input line_addr_t addr);
    logic [NUM_CLUSTERS-1:0] others;
    others = entry.sharers & ~(NUM_CLUSTERS'(1) << entry.txn.requester);
    entry.txn.inv_wait = others;
    for (int c = 0; c < NUM_CLUSTERS; c++) if (others[c]) forward(MSG_INV, c, addr, entry.txn.tag);
    grant_after_invalidation(entry, addr);
  endfunction

  function automatic void try_close(ref home_line_t entry, input line_addr_t addr);
    int requester;
    if (!entry.txn.busy) return;
    if (!(entry.txn.unblocked || entry.txn.requester_gone)) return;
    if (entry.txn.fwd_target >= 0 && !entry.txn.fwd_answered) return;
    if (entry.txn.inv_wait != 0) return;
    requester = entry.txn.requester;
    if (entry.txn.requester_gone) begin
      entry.owner = -1;
      // the other sharers of a GetX or Upg have been invalidated though the requester is gone
      if (entry.txn.kind != MSG_GETS) entry.sharers = '0;
      else if (entry.txn.fwd_shared) entry.sharers = NUM_CLUSTERS'(1) << entry.txn.fwd_target;
    end else if (entry.txn.kind == MSG_GETS) begin
      if (entry.txn.fwd_shared) begin
        entry.owner = -1;
        entry.sharers = (NUM_CLUSTERS'(1) << entry.txn.fwd_target) |
            (NUM_CLUSTERS'(1) << requester);
      end else if (entry.txn.grant == GRANT_E) begin
        entry.owner   = requester;
        entry.sharers = '0;
      end else entry.sharers |= NUM_CLUSTERS'(1) << requester;
    end else begin
      entry.owner   = requester;
      entry.sharers = '0;
    end
    if (entry.txn.putm_from_requester) begin
      entry.owner = -1;
      entry.sharers &= ~(NUM_CLUSTERS'(1) << requester);
    end
    if (entry.txn.lost) poison_lost(entry, addr);
    entry.txn.busy = 0;
  endfunction

  function automatic void take_request(tb_msg_t msg);
    int cluster;
    logic [RAC_W-1:0] slot;
    cluster = int'(msg.hdr.src);
    slot = msg.hdr.tag.entry;
    if (cluster >= NUM_CLUSTERS || !registered[cluster] || msg.hdr.tag.cluster != cluster_t'(cluster)
        || msg.hdr.tag.epoch != epoch[cluster]) begin
      drop(msg, "epoch or cluster");
      return;
    end
    if (!expected_tag(req_next[cluster][slot], req_gen[cluster][slot], req_attempt[cluster][slot],
                      msg.hdr.tag)) begin
      drop(msg, "tag not the next one of its entry");
      return;
    end
    if (msg.fault != 0) home_faults_taken++;
    req_next[cluster][slot] = NEXT_NONE;
    if (!serve_request(msg, parked.size())) parked.push_back(msg);
  endfunction

  function automatic bit parked_for(line_addr_t addr, int ahead);
    for (int i = 0; i < ahead; i++) if (parked[i].hdr.addr == addr) return 1;
    return 0;
  endfunction

  // The last attempt is never Nacked, so attempt numbers cannot wrap. It waits for the line,
  // ahead of any reservation.
  function automatic bit serve_request(tb_msg_t msg, int position);
    int cluster;
    line_addr_t addr;
    home_line_t entry;
    msg_type_e kind;
    logic [RAC_W-1:0] slot;
    bit busy;
    cluster = int'(msg.hdr.src);
    addr = msg.hdr.addr;
    slot = msg.hdr.tag.entry;
    entry = line_of(addr);
    busy = entry.txn.busy || parked_for(addr, position);
    if (msg.hdr.tag.attempt == LAST_ATTEMPT) begin
      if (busy) return 0;
    end else if (busy || (entry.reserved && !(entry.reserve_cluster == cluster &&
                                              entry.reserve_entry == slot))) begin
      send(MSG_NACK, cluster, addr, msg.hdr.tag);
      home_nacks++;
      req_next[cluster][slot] = NEXT_TAG;
      req_gen[cluster][slot] = msg.hdr.tag.gen;
      req_attempt[cluster][slot] = msg.hdr.tag.attempt + 1;
      if (msg.hdr.tag.escalated && !entry.reserved) begin
        entry.reserved = 1;
        entry.reserve_cluster = cluster;
        entry.reserve_entry = slot;
      end
      lines[addr] = entry;
      return 1;
    end
    if (!wrap_safe(req_opened[cluster][slot][GEN_W'(msg.hdr.tag.gen+1)])) begin
      home_wrap_wait_cycles++;
      return 0;
    end
    if (entry.reserve_cluster == cluster && entry.reserve_entry == slot) entry.reserved = 0;
    req_next[cluster][slot] = NEXT_TAG;
    req_gen[cluster][slot] = msg.hdr.tag.gen + 1;
    req_attempt[cluster][slot] = 0;
    req_opened[cluster][slot][msg.hdr.tag.gen] = cycle;

    // open the transaction
    kind = msg.hdr.msg_type;
    if (kind == MSG_UPG && !(entry.sharers[cluster] && entry.owner < 0)) kind = MSG_GETX;
    if (entry.owner == cluster) entry.owner = -1;
    entry.txn = idle_txn();
    entry.txn.busy = 1;
    entry.txn.requester = cluster;
    entry.txn.tag = msg.hdr.tag;
    entry.txn.kind = kind;
    entry.txn.fwd_target = -1;
    entry.txn.opened = cycle;
    open_lines.push_back(addr);
    if (entry.owner >= 0) begin
      entry.txn.fwd_target = entry.owner;
      entry.txn.fwd_type   = (kind == MSG_GETS) ? MSG_FWDGETS : MSG_FWDGETX;
      forward(entry.txn.fwd_type, entry.owner, addr, msg.hdr.tag);
    end else if (kind == MSG_GETS) begin
      send_data(entry, addr,
                (entry.sharers & ~(NUM_CLUSTERS'(1) << cluster)) != 0 ? GRANT_S : GRANT_E);
    end else invalidate_others(entry, addr);
    lines[addr] = entry;
    return 1;
  endfunction

  function automatic void serve_parked();
    tb_msg_t waiting[$];
    waiting = parked;
    parked.delete();
    foreach (waiting[i]) begin
      parked.push_back(waiting[i]);
      if (serve_request(waiting[i], parked.size() - 1)) void'(parked.pop_back());
    end
  endfunction

  function automatic bit matches_txn(home_line_t entry, tb_msg_t msg);
    return entry.txn.busy && entry.txn.tag == msg.hdr.tag;
  endfunction

  function automatic void take_answer(tb_msg_t msg);
    int cluster;
    line_addr_t addr;
    home_line_t entry;
    cluster = int'(msg.hdr.src);
    addr = msg.hdr.addr;
    entry = line_of(addr);
    if (cluster >= NUM_CLUSTERS || !matches_txn(entry, msg)) begin
      drop(msg, "no open transaction");
      return;
    end
    case (msg.hdr.msg_type)
      MSG_UNBLOCK: begin
        if (cluster != entry.txn.requester || entry.txn.requester_gone || entry.txn.unblocked) begin
          drop(msg, "Unblock not from the requester");
          return;
        end
        entry.txn.unblocked = 1;
      end
      MSG_INVACK: begin
        if (!entry.txn.inv_wait[cluster] || !forward_answered(cluster, addr, msg.hdr.tag)) begin
          drop(msg, "InvAck not awaited");
          return;
        end
        entry.txn.inv_wait[cluster] = 0;
        grant_after_invalidation(entry, addr);
      end
      default: begin
        bit legal;
        legal = cluster == entry.txn.fwd_target && !entry.txn.fwd_answered;
        if (msg.hdr.msg_type == MSG_FWDACK) legal &= entry.txn.fwd_type == MSG_FWDGETX;
        if (msg.hdr.msg_type inside {MSG_SHACK, MSG_SHWB})
          legal &= entry.txn.fwd_type == MSG_FWDGETS;
        if (!legal || !forward_answered(cluster, addr, msg.hdr.tag)) begin
          drop(msg, "forward answer not awaited");
          return;
        end
        entry.txn.fwd_answered = 1;
        entry.txn.fwd_data = msg.hdr.msg_type != MSG_NACKSD;
        case (msg.hdr.msg_type)
          MSG_SHWB: begin
            entry.data = msg.data;
            entry.poison = msg.poison;
            if (!msg.poison && reset_poisoned.exists(addr)) reset_poisoned.delete(addr);
            entry.txn.fwd_shared = 1;
          end
          MSG_SHACK: entry.txn.fwd_shared = 1;
          MSG_NACKSD: begin
            entry.owner = -1;
            if (!entry.txn.requester_gone)
              send_data(entry, addr, entry.txn.kind == MSG_GETS ? GRANT_E : GRANT_M);
          end
          MSG_FWDACK: entry.txn.fwd_moved = 1;
          default:   ;
        endcase
        // the owner sent its line to a requester that has since been reset
        if (entry.txn.fwd_moved && entry.txn.requester_gone) lose_line(entry, addr);
      end
    endcase
    try_close(entry, addr);
    lines[addr] = entry;
  endfunction

  // the WbAck lets the entry send its next PutM
  function automatic void release_wbacks();
    if (home_hold_wback) return;
    for (int i = 0; i < held_wback.size(); i++)
    if (wrap_safe(held_until[i])) begin
      tb_msg_t ack;
      int cluster;
      logic [RAC_W-1:0] slot;
      ack = held_wback[i];
      cluster = int'(ack.hdr.dst);
      slot = ack.hdr.tag.entry;
      putm_next[cluster][slot] = NEXT_TAG;
      putm_gen[cluster][slot] = ack.hdr.tag.gen + 1;
      fabric_send(ack);
      held_wback.delete(i);
      held_until.delete(i);
      i--;
    end else home_wrap_wait_cycles++;
  endfunction

  function automatic void take_putm(tb_msg_t msg);
    int cluster;
    line_addr_t addr;
    home_line_t entry;
    logic [RAC_W-1:0] slot;
    cluster = int'(msg.hdr.src);
    addr = msg.hdr.addr;
    slot = msg.hdr.tag.entry;
    if (cluster >= NUM_CLUSTERS || !registered[cluster] || msg.hdr.tag.cluster != cluster_t'(cluster)
        || msg.hdr.tag.epoch != epoch[cluster]) begin
      drop(msg, "epoch or cluster");
      return;
    end
    if (!expected_tag(putm_next[cluster][slot], putm_gen[cluster][slot], '0, msg.hdr.tag)) begin
      drop(msg, "PutM tag not the next one of its entry");
      return;
    end
    if (msg.fault != 0) home_faults_taken++;
    putm_next[cluster][slot] = NEXT_NONE;
    putm_taken[cluster][slot][msg.hdr.tag.gen] = cycle;
    held_wback.push_back(make_msg(MSG_WBACK, HOME, cluster, addr, msg.hdr.tag));
    held_until.push_back(putm_taken[cluster][slot][GEN_W'(msg.hdr.tag.gen+1)]);
    release_wbacks();
    entry = line_of(addr);
    if (entry.owner == cluster && !(entry.txn.busy && entry.txn.putm_from_requester)) begin
      entry.data   = msg.data;
      entry.poison = msg.poison;
      entry.owner  = -1;
    end else if (entry.txn.busy && entry.txn.requester == cluster && !entry.txn.requester_gone) begin
      entry.data = msg.data;
      entry.poison = msg.poison;
      entry.txn.putm_from_requester = 1;
      home_putm_from_requester++;
    end else begin
      home_stale_putm++;
      lines[addr] = entry;
      return;
    end
    entry.txn.lost = 0;
    entry.txn.written = 1;
    if (!msg.poison && reset_poisoned.exists(addr)) reset_poisoned.delete(addr);
    lines[addr] = entry;
  endfunction

  function automatic void take_cluster_reset(tb_msg_t msg);
    int cluster;
    req_tag_t tag;
    cluster = int'(msg.hdr.src);
    if (cluster >= NUM_CLUSTERS) begin
      drop(msg, "ClusterReset from a non-cluster");
      return;
    end
    if (!(registered[cluster] && epoch[cluster] == msg.hdr.dst_epoch)) begin
      registered[cluster] = 1;
      epoch[cluster] = msg.hdr.dst_epoch;
      forget_tags(cluster);
      parked = parked.find(item) with (int'(item.hdr.src) != cluster);
      for (int i = held_wback.size() - 1; i >= 0; i--)
      if (int'(held_wback[i].hdr.dst) == cluster) begin
        held_wback.delete(i);
        held_until.delete(i);
      end
      next_seq[cluster] = '0;
      fwd_out[cluster].delete();
      fwd_hold[cluster].delete();
      foreach (lines[addr]) begin
        home_line_t entry;
        entry = lines[addr];
        entry.sharers[cluster] = 0;
        entry.txn.written = 0;

        // lines whose only good copy was in the reset cluster
        if (entry.owner == cluster &&
            !(entry.txn.busy && entry.txn.fwd_target == cluster && entry.txn.fwd_answered))
          lose_line(entry, addr);
        else if (entry.txn.busy && entry.txn.requester == cluster && !entry.txn.requester_gone &&
                 (entry.txn.granted || entry.txn.fwd_moved))
          lose_line(entry, addr);

        if (entry.owner == cluster) entry.owner = -1;
        if (entry.reserved && entry.reserve_cluster == cluster) entry.reserved = 0;
        if (entry.txn.busy) begin
          if (entry.txn.requester == cluster) entry.txn.requester_gone = 1;

          // a reset target that answered FwdGetS keeps no copy
          if (entry.txn.fwd_target == cluster && entry.txn.fwd_answered) entry.txn.fwd_shared = 0;

          // The unanswered forward counts as NackSD. The grant is S for FwdGetS, not E,
          // because the owner may already have sent the requester its line with grant S.
          // An Unblock already taken means that Data got there first, and it stands.
          if (entry.txn.fwd_target == cluster && !entry.txn.fwd_answered) begin
            entry.txn.fwd_answered = 1;
            if (!entry.txn.unblocked && !entry.txn.requester_gone && !entry.txn.granted)
              send_lost_data(entry, addr, entry.txn.kind == MSG_GETS ? GRANT_S : GRANT_M);
          end
          if (entry.txn.inv_wait[cluster]) begin
            entry.txn.inv_wait[cluster] = 0;
            grant_after_invalidation(entry, addr);
          end
          try_close(entry, addr);
        end
        lines[addr] = entry;
      end
    end else home_duplicate_resets++;
    tag = '0;
    tag.cluster = cluster_t'(cluster);
    tag.epoch = msg.hdr.dst_epoch;
    begin
      tb_msg_t ack;
      ack = make_msg(MSG_CLRESETACK, HOME, cluster, '0, tag);
      ack.hdr.dst_epoch = msg.hdr.dst_epoch;
      fabric_send(ack);
    end
  endfunction

  function automatic void take(tb_msg_t msg);
    if (msg.crc != msg_crc(msg)) begin
      fail("home", $sformatf("bad CRC: %s", msg_text(msg)));
      return;
    end
    if (msg.hdr.dst != HOME) begin
      fail("home", $sformatf("not for the home: %s", msg_text(msg)));
      return;
    end
    case (msg.hdr.msg_type)
      MSG_GETS, MSG_GETX, MSG_UPG: take_request(msg);
      MSG_PUTM: take_putm(msg);
      MSG_CLRESET: take_cluster_reset(msg);
      MSG_UNBLOCK, MSG_FWDACK, MSG_SHACK, MSG_SHWB, MSG_INVACK, MSG_NACKSD: take_answer(msg);
      default: drop(msg, "type the home never takes");
    endcase
  endfunction

  function automatic void count_open();
    int count;
    line_addr_t still[$];
    count = 0;
    foreach (open_lines[i])
    if (lines.exists(open_lines[i]) && lines[open_lines[i]].txn.busy) begin
      still.push_back(open_lines[i]);
      count++;
      if (cycle - lines[open_lines[i]].txn.opened == longint'(2 * req_bound))
        fail("home", $sformatf(
             "transaction on %s open since cycle %0d",
             hex_addr(
                 open_lines[i]
             ),
             lines[open_lines[i]].txn.opened
             ));
    end
    open_lines = still;
    home_busy_lines = count + parked.size() + held_wback.size();
  endfunction

  // answers before new requests
  function automatic bit next_message(output tb_msg_t msg);
    if (fabric_take(HOME, VNET_RSP, msg)) return 1;
    if (fabric_take(HOME, VNET_DAT, msg)) return 1;
    return fabric_take(HOME, VNET_REQ, msg);
  endfunction

  always @(posedge clk) begin
    if (!por_n) begin
      lines.delete();
      open_lines.delete();
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        registered[c] = 0;
        epoch[c] = '0;
        next_seq[c] = '0;
        fwd_out[c].delete();
        fwd_hold[c].delete();
        forget_tags(c);
      end
      parked.delete();
      held_wback.delete();
      held_until.delete();
    end else begin
      tb_msg_t msg;
      int taken;
      taken = 0;
      serve_parked();
      while (taken < PER_CYCLE && next_message(
          msg
      )) begin
        take(msg);
        taken++;
      end
      for (int c = 0; c < NUM_CLUSTERS; c++) release_forwards(c);
      release_wbacks();
      count_open();
    end
  end

  // line and directory view for directed tests
  function automatic int owner_of(line_addr_t addr);
    return line_of(addr).owner;
  endfunction

  function automatic logic [NUM_CLUSTERS-1:0] sharers_of(line_addr_t addr);
    return line_of(addr).sharers;
  endfunction

  // memory as tests see it
  always @(negedge clk) begin
    foreach (watch_lines[i]) begin
      home_line_t entry;
      longint unsigned value;
      entry = line_of(watch_lines[i]);
      watch_poison[i] = entry.poison;
      watch_owner[i] = entry.owner;
      watch_value_ok[i] = line_value(watch_lines[i], entry.data, value);
      watch_value[i] = value;
    end
  end

endmodule
