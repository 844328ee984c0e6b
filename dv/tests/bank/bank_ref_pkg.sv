package bank_ref_pkg;
  import bd_pkg::*;

  // lock and buffer state as the lookup reports it
  typedef struct packed {
    logic trk_hit;
    trk_idx_t trk_owner;
    logic trk_remote;
    logic trk_mergeable;
    logic fwd_hit;
    fwd_idx_t fwd_owner;
    logic wbb_hit;
    wbb_idx_t wbb_idx;
    logic [NUM_WAYS-1:0] trk_locked_ways;
    logic [NUM_WAYS-1:0] fwd_locked_ways;
  } look_t;

  typedef dir_entry_t [NUM_WAYS-1:0] dir_set_t;

  // what one pass must produce
  typedef struct {
    bit evt_valid;
    bank_evt_t evt;
    bit dir_write;
    set_t set;
    dir_set_t dir;
    bit rsv;
    bit rsp_write;
    rsp_line_t rsp;
    bit rsp_data_known;
    bit wbb_req;
    bit wbb_write;
    wbb_idx_t wbb_idx;
    line_addr_t wbb_addr;
    line_t wbb_data;
    bit wbb_poison;
    bit wbb_data_known;
    bit fwd_send;
    fwd_idx_t fwd;
    line_t fwd_data;
    bit fwd_poison;
    bit fwd_dirty;
    bit fwd_data_known;
    bit err;
    syndrome_e syn;
    line_addr_t err_addr;
  } outcome_t;

  // a directory poison update owed to an uncorrectable read
  typedef struct {
    set_t set;
    way_t way;
    tag_t tag;
  } poison_update_t;

  class bank_ref;
    bank_t bank;
    dir_entry_t dir[NUM_SETS][NUM_WAYS];
    tag_t tags[NUM_SETS][NUM_WAYS];
    bit [PLRU_W-1:0] plru[NUM_SETS];
    line_t data[NUM_SETS][NUM_WAYS];
    bit stored_poison[NUM_SETS][NUM_WAYS];
    int ecc[NUM_SETS][NUM_WAYS];
    int inject_armed;
    poison_update_t poison_pending[$];

    function new(bank_t b);
      bank = b;
      clear();
    endfunction

    function void clear();
      for (int s = 0; s < NUM_SETS; s++) begin
        plru[s] = '0;
        for (int w = 0; w < NUM_WAYS; w++) begin
          dir[s][w] = '0;
          tags[s][w] = '0;
          data[s][w] = '0;
          stored_poison[s][w] = 0;
          ecc[s][w] = 0;
        end
      end
      inject_armed   = 0;
      poison_pending = {};
    endfunction

    function dir_set_t get_set(set_t s);
      dir_set_t r;
      for (int w = 0; w < NUM_WAYS; w++) r[w] = dir[s][w];
      return r;
    endfunction

    function int find(line_addr_t a);
      set_t s;
      s = addr_set(a);
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (dir[s][w].state != CL_I && tags[s][w] == addr_tag(a)) return w;
      end
      return -1;
    endfunction

    // tree pseudo-LRU, a node bit of 1 sends the victim to the upper half
    function void touch(set_t s, int w);
      int node;
      int low;
      int high;
      int mid;
      node = 0;
      low  = 0;
      high = NUM_WAYS;
      while (high - low > 1) begin
        mid = (low + high) / 2;
        plru[s][node] = (w < mid);
        if (w >= mid) begin
          low  = mid;
          node = 2 * node + 2;
        end else begin
          high = mid;
          node = 2 * node + 1;
        end
      end
    endfunction

    // ways that a tracker or forward entry holds are never victims
    function int victim(set_t s, logic [NUM_WAYS-1:0] locked);
      bit [NUM_WAYS-1:0] pick;
      int node;
      int low;
      int high;
      int mid;
      bit upper_has;
      bit lower_has;
      bit up;
      pick = '0;
      for (int w = 0; w < NUM_WAYS; w++)
      if (!dir[s][w].busy && !locked[w] && dir[s][w].state == CL_I) pick[w] = 1;
      if (pick == 0)
        for (int w = 0; w < NUM_WAYS; w++)
        if (!dir[s][w].busy && !locked[w] && dir[s][w].sharers == 0) pick[w] = 1;
      if (pick == 0)
        for (int w = 0; w < NUM_WAYS; w++) if (!dir[s][w].busy && !locked[w]) pick[w] = 1;
      if (pick == 0) return -1;
      node = 0;
      low  = 0;
      high = NUM_WAYS;
      while (high - low > 1) begin
        mid = (low + high) / 2;
        upper_has = 0;
        lower_has = 0;
        for (int w = low; w < mid; w++) lower_has |= pick[w];
        for (int w = mid; w < high; w++) upper_has |= pick[w];
        up = plru[s][node] ? upper_has : !lower_has;
        if (up) begin
          low  = mid;
          node = 2 * node + 2;
        end else begin
          high = mid;
          node = 2 * node + 1;
        end
      end
      return low;
    endfunction

    // data array
    function void write_line(set_t s, int w, line_t d, bit p);
      data[s][w] = d;
      stored_poison[s][w] = p;
      ecc[s][w] = inject_armed;
      inject_armed = 0;
      for (int i = poison_pending.size() - 1; i >= 0; i--)
      if (poison_pending[i].set == s && poison_pending[i].way == way_t'(w))
        poison_pending.delete(i);
    endfunction

    function void read_line(set_t s, int w, line_addr_t a, ref outcome_t o, output line_t d,
                            output logic [BEATS-1:0] p, output bit known);
      d = data[s][w];
      p = {BEATS{stored_poison[s][w] | dir[s][w].poison}};
      known = 1;
      if (ecc[s][w] == 1) begin
        o.err = 1;
        o.syn = SYN_ECC_CORRECTED;
        o.err_addr = a;
      end else if (ecc[s][w] == 2) begin
        o.err = 1;
        o.syn = SYN_ECC_UNCORRECTED;
        o.err_addr = a;
        p[0] = 1;
        known = 0;
        if (!dir[s][w].poison) poison_pending.push_back('{s, way_t'(w), tags[s][w]});
      end
    endfunction

    // updates whose line has left its way are dropped by their pass
    function int poison_owed();
      for (int i = poison_pending.size() - 1; i >= 0; i--) begin
        if (dir[poison_pending[i].set][poison_pending[i].way].state == CL_I ||
            tags[poison_pending[i].set][poison_pending[i].way] != poison_pending[i].tag)
          poison_pending.delete(i);
      end
      return poison_pending.size();
    endfunction

    // the poison update pass for set s, matched by its result when two are
    // owed in one set: returns 0 when none was due
    function bit apply_poison(set_t s, dir_set_t seen, output dir_set_t r);
      int pick;
      void'(poison_owed());
      pick = -1;
      foreach (poison_pending[i]) begin
        if (poison_pending[i].set == s) begin
          if (pick < 0) pick = i;
          if (seen[poison_pending[i].way].poison && !dir[s][poison_pending[i].way].poison)
            pick = i;
        end
      end
      if (pick < 0) return 0;
      if (dir[s][poison_pending[pick].way].state != CL_I &&
          tags[s][poison_pending[pick].way] == poison_pending[pick].tag)
        dir[s][poison_pending[pick].way].poison = 1;
      poison_pending.delete(pick);
      r = get_set(s);
      return 1;
    endfunction

    function void grant_data(set_t s, int w, line_addr_t a, bit from_pass, pass_t p,
                             ref outcome_t o);
      line_t d;
      logic [BEATS-1:0] pz;
      bit known;
      if (from_pass) begin
        o.rsp.data = p.data;
        o.rsp.poison = {BEATS{p.poison}};
        o.rsp_data_known = 1;
      end else begin
        read_line(s, w, a, o, d, pz, known);
        o.rsp.data = d;
        o.rsp.poison = pz;
        o.rsp_data_known = known;
      end
    endfunction

    function void do_request(pass_t p, look_t lk, ref outcome_t o);
      set_t s;
      int hw;
      core_t rc;
      core_vec_t rb;
      core_vec_t others;
      dir_entry_t e;
      bit snpdone;
      bit other_trk;
      bit wrote;
      bit write_op;
      int v;
      s = addr_set(p.addr);
      hw = find(p.addr);
      rc = p.trk[TRK_W-1-:CORE_W];
      rb = core_vec_t'(1) << rc;
      snpdone = p.kind == PASS_SNPDONE;
      other_trk = lk.trk_hit && lk.trk_owner != p.trk;
      write_op = p.op == REQ_RDX || p.op == REQ_UPG;
      wrote = 0;
      o.rsp.addr = p.addr;
      o.rsp.id = p.trk[TXN_ID_W-1:0];

      // snoop results
      if (snpdone && hw >= 0) begin
        e = dir[s][hw];
        if (p.has_data) begin
          e.state  = CL_M;
          e.poison = p.poison;
          write_line(s, hw, p.data, p.poison);
          wrote = 1;
        end
        if (p.op != REQ_RDS) e.sharers &= ~p.cores;
        e.l1_excl   = 0;
        dir[s][hw]  = e;
        o.dir_write = 1;
      end

      o.evt.trk = p.trk;
      if (!snpdone && lk.wbb_hit) begin
        o.evt.kind = EVT_WAIT;
        o.evt.owner = p.trk;
        o.evt.owner_is_fwd = 0;
        o.evt.wbb = lk.wbb_idx;
      end else if (!snpdone && p.op == REQ_RDS && other_trk && lk.trk_mergeable) begin
        o.evt.kind  = EVT_MERGE;
        o.evt.owner = lk.trk_owner;
      end else if (!snpdone && other_trk) begin
        o.evt.kind = EVT_WAIT;
        o.evt.owner = lk.trk_owner;
        o.evt.owner_is_fwd = 0;
      end else if (!snpdone && lk.fwd_hit) begin
        o.evt.kind = EVT_WAIT;
        o.evt.owner = trk_idx_t'(lk.fwd_owner);
        o.evt.owner_is_fwd = 1;
      end else if (hw >= 0) begin
        e = dir[s][hw];
        others = e.sharers & ~rb;
        if (write_op) begin
          if (others != 0) begin
            o.evt.kind   = EVT_SNOOP;
            o.evt.snp_op = SNP_INV;
            o.evt.cores  = others;
          end else if (e.state == CL_E || e.state == CL_M) begin
            o.evt.kind  = EVT_GRANT;
            o.rsp_write = 1;
            if (p.op == REQ_UPG && e.sharers[rc]) begin
              o.rsp.op = RSP_GRANTX;
            end else begin
              o.rsp.op = RSP_DATAM;
              grant_data(s, hw, p.addr, wrote, p, o);
            end
            e.sharers   = rb;
            e.l1_excl   = 1;
            dir[s][hw]  = e;
            o.dir_write = 1;
            touch(s, hw);
          end else begin
            o.evt.kind = EVT_MISS;
            o.evt.msg_type = (p.op == REQ_UPG && e.sharers[rc]) ? MSG_UPG : MSG_GETX;
            o.evt.way = way_t'(hw);
            o.evt.rac = rac_idx_t'(p.trk);
            o.evt.victim_valid = 0;
            dir[s][hw].busy = 1;
            o.dir_write = 1;
            touch(s, hw);
          end
        end else begin
          if (e.l1_excl && others != 0) begin
            o.evt.kind   = EVT_SNOOP;
            o.evt.snp_op = SNP_SHARED;
            o.evt.cores  = others;
          end else begin
            o.evt.kind  = EVT_GRANT;
            o.rsp_write = 1;
            grant_data(s, hw, p.addr, wrote, p, o);
            if (others == 0 && (e.state == CL_E || e.state == CL_M)) begin
              o.rsp.op  = RSP_DATAE;
              e.l1_excl = 1;
            end else begin
              o.rsp.op  = RSP_DATAS;
              e.l1_excl = 0;
            end
            e.sharers |= rb;
            dir[s][hw]  = e;
            o.dir_write = 1;
            touch(s, hw);
          end
        end
      end else begin
        v = victim(s, lk.trk_locked_ways | lk.fwd_locked_ways);
        if (v < 0) begin
          o.evt.kind = EVT_RETRY;
          o.evt.msg_type = msg_type_e'({1'b0, p.kind});
        end else begin
          e = dir[s][v];
          o.evt.kind = EVT_MISS;
          o.evt.msg_type = write_op ? MSG_GETX : MSG_GETS;
          o.evt.way = way_t'(v);
          o.evt.rac = rac_idx_t'(p.trk);
          o.evt.victim_valid = e.state != CL_I;
          o.evt.victim_dirty = e.state == CL_M;
          o.evt.victim_sharers = e.sharers;
          o.evt.victim_addr = make_addr(bank, s, tags[s][v]);
          dir[s][v].busy = 1;
          o.dir_write = 1;
          touch(s, v);
        end
      end
    endfunction

    function void do_writeback(pass_t p, ref outcome_t o);
      set_t s;
      int hw;
      core_vec_t rb;
      s = addr_set(p.addr);
      hw = find(p.addr);
      rb = core_vec_t'(1) << p.trk[TRK_W-1-:CORE_W];
      o.evt.kind = EVT_WB_DONE;
      o.evt.cores = rb;
      o.rsp.addr = p.addr;
      if (hw >= 0 && dir[s][hw].l1_excl && dir[s][hw].sharers == rb) begin
        write_line(s, hw, p.data, p.poison);
        dir[s][hw].state = CL_M;
        dir[s][hw].sharers = 0;
        dir[s][hw].l1_excl = 0;
        dir[s][hw].poison = p.poison;
        o.dir_write = 1;
        o.rsp_write = 1;
        o.rsp.op = RSP_WBACK;
        o.rsp.id = 0;
      end else begin
        o.err = 1;
        o.syn = SYN_WB_NOT_OWNER;
        o.err_addr = p.addr;
      end
    endfunction

    function void do_evict(pass_t p, bit gnt, wbb_idx_t gnt_idx, ref outcome_t o);
      set_t s;
      int w;
      dir_entry_t e;
      bit dirty;
      line_t d;
      logic [BEATS-1:0] pz;
      bit known;
      s = addr_set(p.addr);
      w = p.way;
      e = dir[s][w];
      dirty = e.state == CL_M || p.has_data;
      o.wbb_req = dirty;
      o.evt.trk = p.trk;
      if (dirty && !gnt) begin
        o.evt.kind = EVT_RETRY;
        o.evt.msg_type = msg_type_e'({1'b0, p.kind});
        return;
      end
      o.evt.kind  = EVT_EVICT_DONE;
      o.evt.rac   = p.rac;
      o.evt.wbb   = gnt_idx;
      o.evt.dirty = dirty;
      if (dirty) begin
        o.wbb_write = 1;
        o.wbb_idx   = gnt_idx;
        o.wbb_addr  = make_addr(bank, s, tags[s][w]);
        if (p.has_data) begin
          o.wbb_data = p.data;
          o.wbb_poison = p.poison;
          o.wbb_data_known = 1;
        end else begin
          read_line(s, w, o.wbb_addr, o, d, pz, known);
          o.wbb_data = d;
          o.wbb_poison = |pz;
          o.wbb_data_known = known;
        end
      end
      dir[s][w] = '0;
      dir[s][w].busy = 1;
      o.dir_write = 1;
    endfunction

    function void do_fill(pass_t p, ref outcome_t o);
      set_t s;
      int w;
      dir_entry_t e;
      s = addr_set(p.addr);
      w = p.way;
      tags[s][w] = addr_tag(p.addr);
      e = dir[s][w];
      e.state = cl_state_e'(p.grant);
      e.sharers = p.cores;
      e.l1_excl = $countones(p.cores) == 1 && (p.grant == GRANT_E || p.grant == GRANT_M);
      e.busy = 0;
      if (p.has_data) begin
        e.poison = p.poison;
        write_line(s, w, p.data, p.poison);
      end
      dir[s][w]   = e;
      o.dir_write = 1;
      touch(s, w);
      o.evt.kind = EVT_FILL_DONE;
      o.evt.trk  = p.trk;
      o.evt.rac  = p.rac;
    endfunction

    function void do_forward(pass_t p, look_t lk, ref outcome_t o);
      set_t s;
      int hw;
      dir_entry_t e;
      bit done;
      bit l1;
      bit local_held;
      line_t d;
      logic [BEATS-1:0] pz;
      bit known;
      s = addr_set(p.addr);
      hw = find(p.addr);
      done = p.kind == PASS_FWDDONE;
      l1 = done && p.has_data;
      e = (hw >= 0) ? dir[s][hw] : '0;
      if (done && hw >= 0) begin
        if (p.fwd_type != MSG_FWDGETS) e.sharers &= ~p.cores;
        e.l1_excl   = 0;
        dir[s][hw]  = e;
        o.dir_write = 1;
      end
      local_held = (lk.trk_hit && !lk.trk_remote) || (lk.fwd_hit && lk.fwd_owner != p.fwd);
      o.evt.kind = EVT_FWD_RESULT;
      o.evt.fwd  = p.fwd;
      if (!done && lk.wbb_hit) begin
        if (p.fwd_type == MSG_INV) o.evt.fwd_result = FWDR_NOT_HELD;
        else begin
          o.evt.fwd_result = FWDR_WBB;
          o.evt.wbb = lk.wbb_idx;
        end
      end else if (local_held) begin
        o.evt.fwd_result = FWDR_WAIT;
        if (lk.trk_hit && !lk.trk_remote) begin
          o.evt.owner = lk.trk_owner;
          o.evt.owner_is_fwd = 0;
        end else begin
          o.evt.owner = trk_idx_t'(lk.fwd_owner);
          o.evt.owner_is_fwd = 1;
        end
      end else if (hw < 0) begin
        o.evt.fwd_result = FWDR_NOT_HELD;
      end else if ((e.state == CL_S) != (p.fwd_type == MSG_INV)) begin
        o.evt.fwd_result = FWDR_ILLEGAL;
      end else if (p.fwd_type == MSG_FWDGETS && e.l1_excl && e.sharers != 0) begin
        o.evt.fwd_result = FWDR_RECALL;
        o.evt.snp_op = SNP_SHARED;
        o.evt.cores = e.sharers;
      end else if (p.fwd_type != MSG_FWDGETS && e.sharers != 0) begin
        o.evt.fwd_result = FWDR_RECALL;
        o.evt.snp_op = SNP_INV;
        o.evt.cores = e.sharers;
      end else begin
        o.evt.fwd_result = FWDR_DATA;
        o.dir_write = 1;
        if (p.fwd_type != MSG_INV) begin
          o.fwd_send = 1;
          o.fwd = p.fwd;
          o.fwd_dirty = e.state == CL_M || l1;
          o.evt.dirty = o.fwd_dirty;
          if (l1) begin
            o.fwd_data = p.data;
            o.fwd_poison = p.poison;
            o.fwd_data_known = 1;
          end else begin
            read_line(s, hw, p.addr, o, d, pz, known);
            o.fwd_data = d;
            o.fwd_poison = |pz;
            o.fwd_data_known = known;
          end
        end
        if (p.fwd_type == MSG_FWDGETS) begin
          if (l1) begin
            write_line(s, hw, p.data, p.poison);
            e.poison = p.poison;
          end
          e.state   = CL_S;
          e.l1_excl = 0;
        end else begin
          e.state   = CL_I;
          e.sharers = 0;
          e.l1_excl = 0;
          e.poison  = 0;
        end
        dir[s][hw] = e;
      end
    endfunction

    function void decode(pass_t p, look_t lk, bit gnt, wbb_idx_t gnt_idx, output outcome_t o);
      o.evt = '0;
      o.dir_write = 0;
      o.dir = '0;
      o.rsp_write = 0;
      o.rsp = '0;
      o.rsp_data_known = 0;
      o.wbb_req = 0;
      o.wbb_write = 0;
      o.wbb_idx = '0;
      o.wbb_addr = '0;
      o.wbb_data = '0;
      o.wbb_poison = 0;
      o.wbb_data_known = 0;
      o.fwd_send = 0;
      o.fwd = '0;
      o.fwd_data = '0;
      o.fwd_poison = 0;
      o.fwd_dirty = 0;
      o.fwd_data_known = 0;
      o.err = 0;
      o.syn = SYN_NONE;
      o.err_addr = '0;
      o.evt_valid = 1;
      o.evt.addr = p.addr;
      o.set = addr_set(p.addr);
      o.rsv = p.kind == PASS_REQ || p.kind == PASS_SNPDONE || p.kind == PASS_WB;
      case (p.kind)
        PASS_REQ, PASS_SNPDONE: do_request(p, lk, o);
        PASS_WB: do_writeback(p, o);
        PASS_EVICT: do_evict(p, gnt, gnt_idx, o);
        PASS_FILL: do_fill(p, o);
        PASS_FWD, PASS_FWDDONE: do_forward(p, lk, o);
        default: o.evt_valid = 0;
      endcase
      o.dir = get_set(o.set);
    endfunction

  endclass

endpackage
