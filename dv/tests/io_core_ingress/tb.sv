module tb;
  import bd_pkg::*;
  import bd_unit_pkg::*;

  localparam int CYCLES = 12000;

  // beat faults a core model can send
  typedef enum int {
    BEAT_OK,
    BEAT1_ALONE,
    BEAT0_CUT
  } beat_fault_e;

  typedef struct {
    core_srsp_op_e op;
    txn_id_t id;
    snp_tag_t tag;
    line_addr_t addr;
    line_t data;
    logic [1:0] poison;
    beat_fault_e fault;
    // a GrantAck whose ID the core already gave to its next request
    logic early;
  } srsp_msg_t;

  typedef struct {
    syndrome_e syndrome;
    int core;
    line_addr_t addr;
  } err_exp_t;

  typedef struct {
    int due;
    int bank;
    bank_evt_t evt;
  } evt_sched_t;

  logic clk;
  logic rst_n;

  initial run_clock(clk);

  bd_init_if init ();
  bd_req_if req_out[NUM_BANKS] ();
  bd_pass_if wb_out[NUM_BANKS] ();
  bd_trk_alloc_if trk_alloc ();
  bd_srsp_if srsp_trk[NUM_CORES] ();
  bd_srsp_if srsp_fwd[NUM_CORES] ();
  bd_evt_if evt[NUM_BANKS] ();
  bd_err_if err ();

  logic [NUM_CORES-1:0] core_req_valid;
  logic [NUM_CORES-1:0] core_req_ready;
  logic [NUM_CORES-1:0][1:0] core_req_op;
  logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_req_id;
  logic [NUM_CORES-1:0][PA_W-1:0] core_req_addr;
  logic [NUM_CORES-1:0] core_srsp_valid;
  logic [NUM_CORES-1:0] core_srsp_ready;
  logic [NUM_CORES-1:0][1:0] core_srsp_op;
  logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_srsp_id;
  logic [NUM_CORES-1:0][SNP_TAG_W-1:0] core_srsp_tag;
  logic [NUM_CORES-1:0][PA_W-1:0] core_srsp_addr;
  logic [NUM_CORES-1:0] core_srsp_beat;
  logic [NUM_CORES-1:0][BEAT_W-1:0] core_srsp_data;
  logic [NUM_CORES-1:0] core_srsp_poison;

  logic ports_open;
  logic fabric_open;
  core_vec_t rsp_full;
  logic [NUM_BANKS-1:0] bank_open;

  assign init.sweep_valid = 1'b0;
  assign init.sweep_set   = '0;
  assign init.ports_open  = ports_open;
  assign init.fabric_open = fabric_open;

  bd_core_ingress dut (
      .clk(clk),
      .rst_n(rst_n),
      .init(init),
      .core_req_valid(core_req_valid),
      .core_req_ready(core_req_ready),
      .core_req_op(core_req_op),
      .core_req_id(core_req_id),
      .core_req_addr(core_req_addr),
      .core_srsp_valid(core_srsp_valid),
      .core_srsp_ready(core_srsp_ready),
      .core_srsp_op(core_srsp_op),
      .core_srsp_id(core_srsp_id),
      .core_srsp_tag(core_srsp_tag),
      .core_srsp_addr(core_srsp_addr),
      .core_srsp_beat(core_srsp_beat),
      .core_srsp_data(core_srsp_data),
      .core_srsp_poison(core_srsp_poison),
      .rsp_full(rsp_full),
      .req_out(req_out),
      .wb_out(wb_out),
      .trk_alloc(trk_alloc),
      .srsp_trk(srsp_trk),
      .srsp_fwd(srsp_fwd),
      .evt(evt),
      .err(err)
  );

  // flat views of the neighbour side
  logic [NUM_BANKS-1:0] bank_valid;
  logic [NUM_BANKS-1:0] bank_ready;
  logic [NUM_BANKS-1:0] bank_take;
  logic [NUM_BANKS-1:0] bank_cancel;
  core_req_t bank_req[NUM_BANKS];
  logic [NUM_BANKS-1:0] wb_valid;
  logic [NUM_BANKS-1:0] wb_ready;
  pass_t wb_pass[NUM_BANKS];
  logic [NUM_BANKS-1:0] wb_take;
  logic [NUM_BANKS-1:0] wb_slot_q;
  logic [NUM_BANKS-1:0] wb_slot_next;
  logic [NUM_BANKS-1:0] slot_before;
  core_vec_t full_before;
  core_t wb_slot_core[NUM_BANKS];
  logic [NUM_BANKS-1:0] evt_valid;
  bank_evt_t evt_data[NUM_BANKS];
  logic [NUM_CORES-1:0] trk_valid;
  logic [NUM_CORES-1:0] trk_ready;
  srsp_line_t trk_line[NUM_CORES];
  logic [NUM_CORES-1:0] fwd_valid;
  logic [NUM_CORES-1:0] fwd_ready;
  srsp_line_t fwd_line[NUM_CORES];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_valid[b] = req_out[b].valid;
    assign bank_req[b] = req_out[b].req;
    assign bank_cancel[b] = req_out[b].cancel;
    // like a bank, refuse a request whose core has no free response line
    assign bank_take[b] = bank_ready[b] && !rsp_full[bank_req[b].core];
    assign req_out[b].ready = bank_take[b];
    assign wb_valid[b] = wb_out[b].valid;
    assign wb_pass[b] = wb_out[b].pass;
    // like a bank, take a write-back of a full core only with a slot held for it
    assign wb_out[b].ready = wb_ready[b] && (wb_slot_q[b] || !rsp_full[wb_pass[b].trk[TRK_W-1-:CORE_W]]);
    assign wb_out[b].slot_held = wb_slot_q[b];
    assign wb_take[b] = wb_valid[b] && wb_out[b].ready;
    assign evt[b].valid = evt_valid[b];
    assign evt[b].evt = evt_data[b];
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    assign trk_valid[c] = srsp_trk[c].valid;
    assign trk_line[c] = srsp_trk[c].srsp;
    assign srsp_trk[c].ready = trk_ready[c];
    assign fwd_valid[c] = srsp_fwd[c].valid;
    assign fwd_line[c] = srsp_fwd[c].srsp;
    assign srsp_fwd[c].ready = fwd_ready[c];
  end

  logic [NUM_TRK-1:0] model_busy;
  logic [NUM_TRK-1:0] model_await;
  logic [NUM_TRK-1:0] model_rel;
  line_addr_t [NUM_TRK-1:0] model_rel_addr;
  core_vec_t model_given_back;
  core_vec_t rsp_full_past;
  core_vec_t given_back_past;
  assign trk_alloc.given_back = model_given_back;
  assign trk_alloc.busy = model_busy;
  assign trk_alloc.await_ack = model_await;
  assign trk_alloc.rel_main = model_rel;
  assign trk_alloc.rel_addr = model_rel_addr;

  // reference state
  int now;
  trk_idx_t claimed_list[$];
  trk_idx_t acked_list[$];
  logic [NUM_CORES-1:0] req_took;
  core_req_t alloc_q[NUM_CORES][$];
  core_req_t bank_q[NUM_CORES][NUM_BANKS][$];
  logic [NUM_TRK-1:0] model_pinned;
  int grant_due[NUM_TRK];
  line_addr_t entry_line[NUM_TRK];
  int ack_hold[NUM_TRK];
  int free_due[NUM_TRK];
  int rel_due[NUM_TRK];
  line_addr_t last_line[NUM_CORES][8];
  logic [NUM_CORES-1:0][7:0] last_line_valid;
  logic [NUM_BANKS-1:0] pend_valid;
  logic [NUM_BANKS-1:0] pend_unclaimed;
  core_req_t pend_req[NUM_BANKS];
  core_req_t cancelled[$];
  core_req_t refused_q[NUM_CORES][$];
  logic [NUM_BANKS-1:0] pend_refused;
  int claim_now[NUM_CORES];
  int ack_now[NUM_CORES];
  int take_now[NUM_BANKS];
  core_req_t take_req[NUM_BANKS];
  int cancel_now[NUM_BANKS];
  int cancels;
  int reissued;
  int held_acks;
  int rel_ended;
  logic [NUM_CORES-1:0][(1<<TXN_ID_W)-1:0] core_id_out;
  srsp_msg_t send_q[NUM_CORES][$];
  int send_beat[NUM_CORES];
  srsp_msg_t expect_out[NUM_CORES][$];
  logic [NUM_CORES-1:0] wb_pending;
  line_addr_t wb_pending_addr[NUM_CORES];
  evt_sched_t evt_q[$];
  err_exp_t err_expect[$];
  int srsp_err_expect[NUM_CORES];
  int srsp_err_seen[NUM_CORES];
  int req_seen_bank[NUM_CORES];
  int bypass_hits;
  int held_reqs;
  int full_left_out;
  int given_back_left_out;
  int wb_full_passed;
  int wb_seen[NUM_CORES];
  int past_busy_bank;
  int waited_behind_wb;
  int wb_done_count;
  int decoys;
  int delivered_srsp;
  int delivered_req;
  int errors_logged;
  int mode;
  logic traffic_on;
  logic req_traffic_on;

  always @(posedge clk) begin
    rsp_full_past   <= rst_n ? rsp_full : '0;
    given_back_past <= rst_n ? model_given_back : '0;
  end

  function automatic line_addr_t addr_in_bank(input int bank);
    line_addr_t a;
    a = 40'({$urandom(), $urandom()});
    a[1:0] = 2'(bank) ^ a[11:10] ^ a[13:12] ^ a[15:14];
    return a;
  endfunction

  function automatic line_t random_line();
    line_t l;
    for (int i = 0; i < LINE_W / 32; i++) l[i*32+:32] = $urandom();
    return l;
  endfunction

  function automatic int first_idle_id(input int c);
    int start;
    start = $urandom_range(0, 7);
    for (int k = 0; k < 8; k++) if (!core_id_out[c][(start+k)%8]) return (start + k) % 8;
    return -1;
  endfunction

  function automatic srsp_msg_t random_srsp(input int c);
    srsp_msg_t m;
    int r;
    r = $urandom_range(0, 2);
    m.op = (r == 0) ? SRSP_WBDATA : (r == 1) ? SRSP_SNPACK : SRSP_SNPACKDATA;
    m.id = txn_id_t'($urandom());
    m.tag = snp_tag_t'($urandom());
    m.addr = (mode == 1) ? addr_in_bank(0) : 40'({$urandom(), $urandom()});
    m.data = random_line();
    m.poison = ($urandom_range(0, 5) == 0) ? 2'($urandom()) : 2'b00;
    m.fault = BEAT_OK;
    m.early = 1'b0;
    return m;
  endfunction

  // one line through a bank: the pass must carry the assembled line
  task automatic check_srsp_out(input int c, input string where, input core_srsp_op_e op,
                                input snp_tag_t tag, input txn_id_t id, input line_addr_t addr,
                                input line_t data, input logic [1:0] poison, input logic is_wb);
    srsp_msg_t exp;
    if (expect_out[c].size() == 0) fail($sformatf("%s core %0d: output nobody sent", where, c));
    if (wb_pending[c])
      fail($sformatf("%s core %0d went before EVT_WB_DONE of %h", where, c, wb_pending_addr[c]));
    exp = expect_out[c].pop_front();
    if (op !== exp.op || addr !== exp.addr)
      fail($sformatf("%s core %0d: op %s addr %h, expected %s %h", where, c, op.name(), addr, exp.op.name(), exp.addr));
    if (is_wb) begin
      if (data !== exp.data || poison[0] !== |exp.poison)
        fail($sformatf("%s core %0d: write-back line or poison differs", where, c));
    end else begin
      if (exp.op != SRSP_GRANTACK && tag !== exp.tag)
        fail($sformatf("%s core %0d tag differs", where, c));
      if (exp.op == SRSP_GRANTACK && id !== exp.id) fail($sformatf("%s core %0d id differs", where, c));
      if (exp.op == SRSP_SNPACKDATA && (data !== exp.data || poison !== exp.poison))
        fail($sformatf("%s core %0d: snoop data differs", where, c));
    end
    delivered_srsp++;
  endtask

  function automatic srsp_msg_t grant_ack(input txn_id_t id, input line_addr_t line,
                                          input logic early);
    srsp_msg_t m;
    m.op = SRSP_GRANTACK;
    m.id = id;
    m.tag = snp_tag_t'($urandom());
    m.addr = line;
    m.data = '0;
    m.poison = '0;
    m.fault = BEAT_OK;
    m.early = early;
    return m;
  endfunction

  // the tracker takes a GrantAck: the entry frees, and its release record holds the
  // line for a few cycles
  function automatic void free_entry(input trk_idx_t t);
    model_busy[t] = 1'b0;
    model_await[t] = 1'b0;
    model_rel[t] = 1'b1;
    model_rel_addr[t] = entry_line[t];
    rel_due[t] = now + $urandom_range(1, 8);
    free_due[t] = -1;
  endfunction

  task automatic sample ();
    // requests into port registers
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!ports_open && core_req_ready[c]) fail($sformatf("core %0d REQ ready before ports open", c));
      if (!fabric_open && core_srsp_ready[c])
        fail($sformatf("core %0d SRSP ready before fabric open", c));
      req_took[c] = core_req_valid[c] && core_req_ready[c];
      if (req_took[c]) begin
        core_req_t r;
        r.core = core_t'(c);
        r.id   = core_req_id[c];
        r.op   = core_req_op_e'(core_req_op[c]);
        r.addr = core_req_addr[c][PA_W-1:6];
        if (r.op == REQ_RSVD) begin
          err_expect.push_back('{SYN_REQ_OPCODE, c, r.addr});
        end else if (model_pinned[{r.core, r.id}]) begin
          err_expect.push_back('{SYN_REQ_ID_BUSY, c, r.addr});
          refused_q[c].push_back(r);
        end else begin
          if (model_busy[{r.core, r.id}]) held_reqs++;
          alloc_q[c].push_back(r);
          bank_q[c][addr_bank(r.addr)].push_back(r);
        end
      end
    end

    // tracker entries claimed
    for (int c = 0; c < NUM_CORES; c++) begin
      if (trk_alloc.valid[c]) begin
        core_req_t exp;
        trk_idx_t  t;
        if (alloc_q[c].size() == 0) fail($sformatf("core %0d: tracker claim with no request", c));
        exp = alloc_q[c].pop_front();
        if (trk_alloc.req[c] !== exp)
          fail($sformatf("core %0d claim %p, expected %p", c, trk_alloc.req[c], exp));
        t = {exp.core, exp.id};
        claim_now[c] = now;
        if (model_busy[t]) fail($sformatf("core %0d claimed busy entry %0d", c, t));
        if (model_rel[t] && model_rel_addr[t] == exp.addr)
          fail($sformatf("core %0d claimed entry %0d for the line its release record holds", c, t));
        claimed_list.push_back(t);
      end
    end

    // The take of the cycle before stands, or is cancelled exactly when it had
    // claimed no tracker entry by its own cycle.
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic expect_cancel;
      expect_cancel = pend_valid[b] && pend_unclaimed[b];
      if (bank_cancel[b] !== expect_cancel)
        fail($sformatf("bank %0d: cancel %b, expected %b after taking %p", b, bank_cancel[b],
                       expect_cancel, pend_req[b]));
      if (bank_cancel[b]) cancel_now[b] = now;
      if (pend_valid[b]) begin
        core_req_t got;
        int c;
        got = pend_req[b];
        c   = int'(got.core);
        if (expect_cancel) begin
          if (!pend_refused[b]) bank_q[c][b].push_back(got);
          if (!pend_refused[b]) cancelled.push_back(got);
          cancels++;
        end else begin
          int hit;
          hit = -1;
          foreach (cancelled[i]) if (hit < 0 && cancelled[i] === got) hit = i;
          if (hit >= 0) begin
            cancelled.delete(hit);
            reissued++;
          end
          req_seen_bank[c]++;
          delivered_req++;
          if (!model_pinned[{got.core, got.id}]) begin
            grant_due[{got.core, got.id}]  = now + $urandom_range(2, 20);
            entry_line[{got.core, got.id}] = got.addr;
          end
        end
      end
      pend_valid[b] = 1'b0;
    end

    // bank request ports: a core's requests for one bank may go in any order, and
    // the picks see rsp_full and given_back of the cycle before
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_valid[b] && rsp_full_past[bank_req[b].core])
        fail($sformatf("bank %0d offered a request of core %0d, whose buffer was full", b,
                       bank_req[b].core));
      if (bank_valid[b] && given_back_past[bank_req[b].core])
        fail($sformatf("bank %0d offered a request of core %0d, whose replay was given back", b,
                       bank_req[b].core));
      if (bank_valid[b] && bank_take[b]) begin
        core_req_t got;
        int c;
        int hit;
        got = bank_req[b];
        c   = int'(got.core);
        hit = -1;
        foreach (bank_q[c][b][i]) if (hit < 0 && bank_q[c][b][i] === got) hit = i;
        pend_refused[b] = 1'b0;
        // a request that its port will refuse may be taken, and must then be cancelled
        if (hit < 0) foreach (refused_q[c][i]) if (refused_q[c][i] === got) pend_refused[b] = 1'b1;
        if (hit >= 0) bank_q[c][b].delete(hit);
        else if (!pend_refused[b])
          fail($sformatf("bank %0d: got %p, which core %0d did not send", b, got, c));
        pend_valid[b] = 1'b1;
        pend_req[b] = got;
        pend_unclaimed[b] = pend_refused[b];
        for (int i = 0; i < alloc_q[c].size(); i++)
        if (alloc_q[c][i] === got) pend_unclaimed[b] = 1'b1;
        take_now[b] = now;
        take_req[b] = got;
      end
    end

    // snoop response channel, taken first because a message can leave in its arrival cycle
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_srsp_valid[c] && core_srsp_ready[c]) begin
        srsp_msg_t m;
        logic two;
        m   = send_q[c][0];
        two = m.op inside {SRSP_WBDATA, SRSP_SNPACKDATA};
        if (m.fault == BEAT1_ALONE) begin
          srsp_err_expect[c]++;
          void'(send_q[c].pop_front());
        end else if (m.fault == BEAT0_CUT) begin
          srsp_err_expect[c]++;
          void'(send_q[c].pop_front());
        end else if (!two || send_beat[c] == 1) begin
          if (wb_pending[c]) waited_behind_wb++;
          if (m.op == SRSP_GRANTACK && !m.early) core_id_out[c][m.id] = 1'b0;
          expect_out[c].push_back(m);
          void'(send_q[c].pop_front());
          send_beat[c] = 0;
        end else begin
          send_beat[c] = 1;
        end
      end
    end

    // Write-back passes, and the slot a bank holds for the one on offer. The
    // pick sees rsp_full and the bank's hold a cycle late.
    for (int b = 0; b < NUM_BANKS; b++) begin
      core_t offered;
      offered = wb_pass[b].trk[TRK_W-1-:CORE_W];
      if (wb_valid[b] && full_before[offered] && !slot_before[b])
        fail($sformatf("bank %0d offered a write-back of core %0d, whose buffer is full", b,
                       offered));
      if (wb_slot_q[b] && (!wb_valid[b] || offered != wb_slot_core[b]))
        fail($sformatf("bank %0d holds a slot for core %0d and was offered another write-back", b,
                       wb_slot_core[b]));
      wb_slot_next[b] = wb_slot_q[b];
      slot_before[b] = wb_slot_q[b];
      if (wb_take[b]) wb_slot_next[b] = 1'b0;
      else if (wb_valid[b] && !rsp_full[offered] && $urandom_range(0, 2) == 0) begin
        wb_slot_next[b] = 1'b1;
        wb_slot_core[b] = offered;
      end
      if (wb_take[b]) begin
        int c;
        c = $clog2(wb_pass[b].cores);
        wb_seen[c]++;
        if (wb_pass[b].kind != PASS_WB || wb_pass[b].cores != core_vec_t'(1 << c) ||
            !wb_pass[b].has_data || !wb_pass[b].dirty)
          fail($sformatf("bank %0d: malformed write-back pass", b));
        if (addr_bank(wb_pass[b].addr) != bank_t'(b)) fail("write-back in the wrong bank");
        check_srsp_out(c, "wb", SRSP_WBDATA, '0, '0, wb_pass[b].addr, wb_pass[b].data, {
                       1'b0, wb_pass[b].poison}, 1'b1);
        wb_pending[c] = 1'b1;
        wb_pending_addr[c] = wb_pass[b].addr;
        begin
          evt_sched_t e;
          e.due = now + ((mode == 2) ? $urandom_range(30, 60) : $urandom_range(3, 12));
          e.bank = b;
          e.evt = '0;
          e.evt.kind = EVT_WB_DONE;
          e.evt.addr = wb_pass[b].addr;
          e.evt.cores = wb_pass[b].cores;
          evt_q.push_back(e);
        end
      end
    end

    // snoop responses and grant acknowledgements
    for (int c = 0; c < NUM_CORES; c++) begin
      if (trk_valid[c] && trk_ready[c]) begin
        srsp_line_t l;
        l = trk_line[c];
        if (l.core != core_t'(c)) fail("srsp_trk core field");
        if (l.op != SRSP_GRANTACK && l.tag[SNP_TAG_FWD_BIT]) fail("forward tag on srsp_trk");
        check_srsp_out(c, "trk", l.op, l.tag, l.id, l.addr, l.data, l.poison, 1'b0);
        if (l.op == SRSP_GRANTACK) begin
          trk_idx_t t;
          t = {core_t'(c), l.id};
          if (!model_await[t]) fail($sformatf("GrantAck for entry %0d that is not granted", t));
          ack_now[c] = now;
          acked_list.push_back(t);
        end
      end
      if (fwd_valid[c] && fwd_ready[c]) begin
        srsp_line_t l;
        l = fwd_line[c];
        if (l.core != core_t'(c) || !l.tag[SNP_TAG_FWD_BIT] || l.op == SRSP_GRANTACK)
          fail("bad message on srsp_fwd");
        check_srsp_out(c, "fwd", l.op, l.tag, l.id, l.addr, l.data, l.poison, 1'b0);
      end
    end

    // error log
    if (err.valid) begin
      errors_logged++;
      if (err.rec.source != ERR_SRC_CORE) fail($sformatf("error source %0d", err.rec.source));
      if (err.rec.syndrome == SYN_SRSP_BEAT) begin
        srsp_err_seen[err.rec.core]++;
      end else begin
        int hit;
        hit = -1;
        foreach (err_expect[i]) begin
          if (hit < 0 && err_expect[i].syndrome == err.rec.syndrome &&
              err_expect[i].core == int'(err.rec.core) && err_expect[i].addr == err.rec.addr)
            hit = i;
        end
        if (hit < 0) fail($sformatf("unexpected error record %p", err.rec));
        err_expect.delete(hit);
        for (int i = 0; i < refused_q[err.rec.core].size(); i++) begin
          if (refused_q[err.rec.core][i].addr == err.rec.addr) begin
            refused_q[err.rec.core].delete(i);
            break;
          end
        end
      end
    end
    full_before = rsp_full;
  endtask

  task automatic drive();
    wb_slot_q = rst_n ? wb_slot_next : '0;
    // Tracker model: the entry state changes are seen from the cycle after. The
    // tracker may keep a GrantAck for a few cycles, as it does while the entry's
    // last release is handed on, and the entry is busy until it takes it.
    foreach (claimed_list[i]) model_busy[claimed_list[i]] = 1'b1;
    for (int t = 0; t < NUM_TRK; t++) begin
      if (rel_due[t] >= 0 && now >= rel_due[t]) begin
        model_rel[t] = 1'b0;
        rel_due[t] = -1;
      end
    end
    foreach (acked_list[i]) begin
      trk_idx_t t;
      t = acked_list[i];
      if (ack_hold[t] > 0) begin
        free_due[t] = now + ack_hold[t];
      end else if (traffic_on && mode >= 2 && $urandom_range(0, 3) == 0) begin
        free_due[t] = now + $urandom_range(1, 4);
      end else begin
        free_entry(t);
      end
      if (free_due[t] >= 0) held_acks++;
      ack_hold[t] = 0;
    end
    for (int t = 0; t < NUM_TRK; t++) begin
      if (free_due[t] >= 0 && now >= free_due[t]) free_entry(trk_idx_t'(t));
    end
    claimed_list.delete();
    acked_list.delete();

    // tracker model: grant some time after the bank took the request
    for (int t = 0; t < NUM_TRK; t++) begin
      if (grant_due[t] >= 0 && now >= grant_due[t]) begin
        logic early;
        grant_due[t] = -1;
        model_await[t] = 1'b1;
        // the core may send its next request on the ID ahead of the GrantAck
        early = traffic_on && ($urandom_range(0, 1) == 0);
        if (early) core_id_out[t/8][t%8] = 1'b0;
        send_q[t/8].push_back(grant_ack(txn_id_t'(t % 8), entry_line[t], early));
      end
    end

    // events: due write-back completions, and decoys that must not release anything
    for (int b = 0; b < NUM_BANKS; b++) begin
      evt_valid[b] = 1'b0;
      evt_data[b]  = '0;
    end
    for (int i = 0; i < evt_q.size(); i++) begin
      if (evt_q[i].due <= now && !evt_valid[evt_q[i].bank]) begin
        int c;
        evt_valid[evt_q[i].bank] = 1'b1;
        evt_data[evt_q[i].bank] = evt_q[i].evt;
        c = $clog2(evt_q[i].evt.cores);
        wb_pending[c] = 1'b0;
        wb_done_count++;
        evt_q.delete(i);
        i--;
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!evt_valid[b] && $urandom_range(0, 3) == 0) begin
        int c;
        int kind;
        c = $urandom_range(0, NUM_CORES - 1);
        kind = $urandom_range(0, 2);
        evt_valid[b] = 1'b1;
        evt_data[b].kind = (kind == 2) ? EVT_GRANT : EVT_WB_DONE;
        evt_data[b].addr = wb_pending[c] && kind != 1 ? wb_pending_addr[c] : 40'({$urandom(), $urandom()});
        evt_data[b].cores = core_vec_t'(1 << c);
        // the right line with another core's bit
        if (kind == 0) evt_data[b].cores = core_vec_t'(1 << ((c + 1) % NUM_CORES));
        decoys++;
      end
    end

    // cores: requests
    for (int c = 0; c < NUM_CORES; c++) begin
      if (req_took[c]) core_req_valid[c] = 1'b0;
      if (!core_req_valid[c] && req_traffic_on && $urandom_range(0, 2) != 0) begin
        int id;
        int bank;
        id   = first_idle_id(c);
        bank = (mode == 1) ? 0 : $urandom_range(0, NUM_BANKS - 1);
        if (id >= 0) begin
          line_addr_t line;
          line = addr_in_bank(bank);
          // now and then the ID's last line, which its release record may still hold
          if (last_line_valid[c][id] && $urandom_range(0, 3) == 0 &&
              (mode != 1 || addr_bank(last_line[c][id]) == 0))
            line = last_line[c][id];
          last_line[c][id] = line;
          last_line_valid[c][id] = 1'b1;
          core_req_valid[c] = 1'b1;
          core_req_id[c] = TXN_ID_W'(id);
          core_req_addr[c] = {line, 6'($urandom())};
          if ($urandom_range(0, 40) == 0) begin
            core_req_op[c] = 2'd3;
          end else begin
            core_req_op[c] = 2'($urandom_range(0, 2));
            core_id_out[c][id] = 1'b1;
          end
        end
      end
    end

    // cores: snoop responses, write-backs and acknowledgements
    for (int c = 0; c < NUM_CORES; c++) begin
      if (traffic_on && send_q[c].size() < 3 && $urandom_range(0, 5) == 0) begin
        srsp_msg_t m;
        m = random_srsp(c);
        if ($urandom_range(0, 30) == 0) begin
          m.fault = ($urandom_range(0, 1) == 0) ? BEAT1_ALONE : BEAT0_CUT;
          m.op = ($urandom_range(0, 1) == 0) ? SRSP_WBDATA : SRSP_SNPACKDATA;
          send_q[c].push_back(m);
          // a cut message needs a following beat 0 to show up
          send_q[c].push_back(random_srsp(c));
        end else begin
          send_q[c].push_back(m);
        end
      end
      if (send_q[c].size() != 0 && (core_srsp_valid[c] || $urandom_range(0, 3) != 0)) begin
        srsp_msg_t m;
        int b;
        m = send_q[c][0];
        b = (m.fault == BEAT1_ALONE) ? 1 : send_beat[c];
        core_srsp_valid[c] = 1'b1;
        core_srsp_op[c] = 2'(m.op);
        core_srsp_id[c] = m.id;
        core_srsp_tag[c] = m.tag;
        core_srsp_addr[c] = {m.addr, 6'd0};
        core_srsp_beat[c] = 1'(b);
        core_srsp_data[c] = m.data[b*BEAT_W+:BEAT_W];
        core_srsp_poison[c] = m.poison[b];
      end else begin
        core_srsp_valid[c] = 1'b0;
      end
    end

    // response buffers fill now and then, and a bank refuses a request of a full core
    for (int c = 0; c < NUM_CORES; c++) begin
      if (traffic_on && mode >= 2 && $urandom_range(0, 19) == 0) rsp_full[c] = !rsp_full[c];
      if (traffic_on && mode < 2 && $urandom_range(0, 3) == 0) rsp_full[c] = 1'b0;
      if (traffic_on && mode >= 2 && $urandom_range(0, 29) == 0)
        model_given_back[c] = !model_given_back[c];
      if (traffic_on && mode < 2) model_given_back[c] = 1'b0;
    end

    // neighbours' ready
    for (int b = 0; b < NUM_BANKS; b++) begin
      case (mode)
        0, 1: bank_ready[b] = 1'b1;
        2: bank_ready[b] = 1'($urandom_range(0, 1));
        default: bank_ready[b] = ($urandom_range(0, 9) == 0);
      endcase
      bank_ready[b] = bank_ready[b] && bank_open[b];
      wb_ready[b] = (mode == 3) ? ($urandom_range(0, 3) == 0) : 1'b1;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      trk_ready[c] = (mode == 3) ? 1'($urandom_range(0, 1)) : 1'b1;
      fwd_ready[c] = (mode >= 2) ? ($urandom_range(0, 3) == 0) : 1'b1;
    end
  endtask

  // the rest of a cycle whose negative edge the caller has already checked
  task automatic finish_cycle();
    sample ();
    @(posedge clk);
    #1;
    now++;
    drive();
  endtask

  task automatic cycle();
    @(negedge clk);
    finish_cycle();
  endtask

  task automatic clear_model();
    core_req_valid = '0;
    req_took = '0;
    core_srsp_valid = '0;
    model_busy = '0;
    model_await = '0;
    model_rel = '0;
    model_rel_addr = '0;
    model_pinned = '0;
    claimed_list.delete();
    acked_list.delete();
    core_id_out = '0;
    wb_pending  = '0;
    evt_q.delete();
    err_expect.delete();
    for (int t = 0; t < NUM_TRK; t++) begin
      grant_due[t] = -1;
      entry_line[t] = '0;
      ack_hold[t] = 0;
      free_due[t] = -1;
      rel_due[t] = -1;
    end
    last_line_valid = '0;
    pend_valid = '0;
    pend_unclaimed = '0;
    pend_refused = '0;
    cancelled.delete();
    for (int c = 0; c < NUM_CORES; c++) begin
      claim_now[c] = -1;
      ack_now[c] = -1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      take_now[b] = -1;
      cancel_now[b] = -1;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      alloc_q[c].delete();
      refused_q[c].delete();
      send_q[c].delete();
      expect_out[c].delete();
      send_beat[c] = 0;
      srsp_err_expect[c] = 0;
      srsp_err_seen[c] = 0;
      for (int b = 0; b < NUM_BANKS; b++) bank_q[c][b].delete();
    end
    evt_valid = '0;
    rsp_full = '0;
    full_before = '0;
    slot_before = '0;
    model_given_back = '0;
    wb_slot_q = '0;
    wb_slot_next = '0;
    bank_open = '1;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    ports_open = 1'b0;
    fabric_open = 1'b0;
    clear_model();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    // the fabric side opens before the request ports
    repeat (5) cycle();
    fabric_open = 1'b1;
    repeat (5) cycle();
    ports_open = 1'b1;
  endtask

  // an idle bank sees a request the cycle after its handshake
  task automatic bypass_check();
    int t0;
    core_req_valid[4] = 1'b1;
    core_req_op[4] = 2'(REQ_RDS);
    core_req_id[4] = 3'd2;
    core_req_addr[4] = {addr_in_bank(1), 6'd0};
    core_id_out[4][2] = 1'b1;
    @(negedge clk);
    if (!core_req_ready[4]) fail("idle port not ready");
    sample ();
    @(posedge clk);
    #1;
    now++;
    core_req_valid[4] = 1'b0;
    @(negedge clk);
    if (!bank_valid[1] || bank_req[1].core != 3'd4 || !trk_alloc.valid[4])
      fail("request did not reach the idle bank the next cycle");
    bypass_hits++;
    sample ();
    @(posedge clk);
    #1;
    now++;
    drive();
  endtask

  // a reused ID: held while its entry awaits GrantAck, refused while it is busy otherwise
  task automatic id_checks();
    trk_idx_t t;
    t = {3'd6, 3'd5};
    // busy and not waiting for an acknowledgement
    model_busy[t] = 1'b1;
    model_pinned[t] = 1'b1;
    core_req_valid[6] = 1'b1;
    core_req_op[6] = 2'(REQ_RDX);
    core_req_id[6] = 3'd5;
    core_req_addr[6] = {addr_in_bank(2), 6'd0};
    repeat (12) begin
      cycle();
      core_req_valid[6] = 1'b0;
    end
    if (err_expect.size() != 0) fail("ID-busy request not logged");
    model_busy[t] = 1'b0;
    model_pinned[t] = 1'b0;

    // granted: the same ID waits at the port until GrantAck
    model_busy[t] = 1'b1;
    model_await[t] = 1'b1;
    core_req_valid[6] = 1'b1;
    core_req_op[6] = 2'(REQ_RDS);
    core_req_id[6] = 3'd5;
    core_req_addr[6] = {addr_in_bank(3), 6'd0};
    core_id_out[6][5] = 1'b1;
    repeat (15) begin
      @(negedge clk);
      if (trk_alloc.valid[6]) fail("request taken while its entry awaits GrantAck");
      sample ();
      @(posedge clk);
      #1;
      now++;
      drive();
    end
    model_busy[t]  = 1'b0;
    model_await[t] = 1'b0;
    repeat (4) cycle();
    if (alloc_q[6].size() != 0) fail("held request not taken after the entry freed");
    held_reqs++;
  endtask

  // an idle entry whose release record still holds a line: a request for that line
  // waits at the port until the record clears, a request for another line goes at once
  task automatic release_record_check();
    trk_idx_t   t;
    line_addr_t held;
    t = {3'd4, 3'd3};
    held = addr_in_bank(1);
    model_rel[t] = 1'b1;
    model_rel_addr[t] = held;
    core_req_valid[4] = 1'b1;
    core_req_op[4] = 2'(REQ_RDS);
    core_req_id[4] = 3'd3;
    core_req_addr[4] = {held, 6'd0};
    core_id_out[4][3] = 1'b1;
    repeat (10) begin
      @(negedge clk);
      if (trk_alloc.valid[4]) fail("request taken for the line its release record holds");
      finish_cycle();
      core_req_valid[4] = 1'b0;
    end
    model_rel[t] = 1'b0;
    @(negedge clk);
    if (!trk_alloc.valid[4]) fail("held request not taken once the release record cleared");
    finish_cycle();
    repeat (4) cycle();
    // the verdict of the cycle before still saw the record, so the request went through its slot
    if (take_now[1] != claim_now[4] + 1)
      fail($sformatf("request claimed at %0d reached its bank at %0d once its release record ended",
                     claim_now[4], take_now[1]));
    rel_ended++;
    held_reqs++;

    // the record of another line does not hold the request
    t = {3'd4, 3'd4};
    model_rel[t] = 1'b1;
    model_rel_addr[t] = held ^ line_addr_t'(1 << 20);
    core_req_valid[4] = 1'b1;
    core_req_op[4] = 2'(REQ_RDS);
    core_req_id[4] = 3'd4;
    core_req_addr[4] = {held, 6'd0};
    core_id_out[4][4] = 1'b1;
    @(negedge clk);
    if (!core_req_ready[4]) fail("idle port not ready");
    finish_cycle();
    core_req_valid[4] = 1'b0;
    @(negedge clk);
    if (!trk_alloc.valid[4]) fail("request not taken in the cycle after the port");
    finish_cycle();
    repeat (4) cycle();
    model_rel[t] = 1'b0;
  endtask

  // an entry whose request was granted its line and awaits the GrantAck
  function automatic void granted(input trk_idx_t t, input line_addr_t line);
    model_busy[t] = 1'b1;
    model_await[t] = 1'b1;
    entry_line[t] = line;
  endfunction

  // until the entry's request is granted, acknowledged and freed
  task automatic wait_idle(input trk_idx_t t);
    int waited;
    waited = 0;
    while ((grant_due[t] >= 0 || model_busy[t] || model_await[t] || free_due[t] >= 0 ||
            send_q[t/8].size() != 0) && waited < 60) begin
      cycle();
      waited++;
    end
    if (model_busy[t]) fail($sformatf("entry %0d not freed", t));
  endtask

  // A request held for its GrantAck reaches its bank from the port in the cycle after
  // the GrantAck is handed to the tracker. If the tracker keeps the GrantAck (hold
  // cycles), that offer is cancelled and the request goes through its slot once the
  // entry frees. A request for the GrantAck's own line is not offered from the port,
  // as the release record holds that line, and goes through its slot once the record ends.
  task automatic ack_verdict_check(input int hold, input bit same_line);
    trk_idx_t t;
    core_req_t r;
    int start;
    int handed;
    int freed;
    int cancels_before;
    t = {3'd1, 3'd3};
    granted(t, addr_in_bank(same_line ? 2 : 0));
    ack_hold[t] = hold;
    send_line(1, 3, same_line ? entry_line[t] : addr_in_bank(2), 4);
    r = alloc_q[1][$];
    repeat (5) cycle();
    if (alloc_q[1].size() != 1) fail("request claimed while its entry awaits GrantAck");
    send_q[1].push_back(grant_ack(3'd3, entry_line[t], 1'b1));
    cancels_before = cancels;
    start = now;
    while (ack_now[1] < start && now < start + 20) cycle();
    if (ack_now[1] < start) fail("GrantAck not handed to the tracker");
    handed = ack_now[1];
    freed = same_line ? rel_due[t] : handed + 1 + hold;
    cycle();
    if (same_line) begin
      if (take_now[2] == handed + 1) fail("request for the GrantAck's line offered from the port");
    end else if (take_now[2] != handed + 1 || take_req[2] !== r) begin
      fail($sformatf("request not offered from the port in the cycle after its GrantAck (%0d, %0d)",
                     handed, take_now[2]));
    end
    repeat (hold + 10) cycle();
    if (claim_now[1] != freed)
      fail($sformatf("request claimed at %0d, its entry freed at %0d", claim_now[1], freed));
    if (hold > 0 && cancel_now[2] != handed + 2)
      fail("bank take not cancelled while the tracker held the GrantAck");
    if (cancels != cancels_before + (hold > 0))
      fail($sformatf("%0d cancels after the GrantAck", cancels - cancels_before));
    if (freed != handed + 1 && take_now[2] != claim_now[1] + 1)
      fail("request not sent through its slot");
    if (bank_q[1][2].size() != 0 || cancelled.size() != 0) fail("request not issued");
    wait_idle(t);
  endtask

  // A request taken at the port in the cycle its ID's GrantAck goes to the tracker
  // reaches its bank from the port in the next cycle, unless it asks for the
  // GrantAck's line. That one waits for the release record and then takes its slot.
  task automatic ack_same_cycle_check(input bit same_line);
    trk_idx_t t;
    core_req_t r;
    srsp_msg_t ack;
    int handed;
    int freed;
    int cancels_before;
    t = {3'd5, 3'd6};
    granted(t, addr_in_bank(same_line ? 0 : 3));
    cancels_before = cancels;
    core_id_out[5][6] = 1'b1;
    cycle();
    ack = grant_ack(3'd6, entry_line[t], 1'b1);
    send_q[5].push_back(ack);
    core_srsp_valid[5] = 1'b1;
    core_srsp_op[5] = 2'(SRSP_GRANTACK);
    core_srsp_id[5] = 3'd6;
    core_srsp_tag[5] = '0;
    core_srsp_addr[5] = {ack.addr, 6'd0};
    core_srsp_beat[5] = 1'b0;
    core_srsp_data[5] = '0;
    core_srsp_poison[5] = 1'b0;
    core_req_valid[5] = 1'b1;
    core_req_op[5] = 2'(REQ_RDX);
    core_req_id[5] = 3'd6;
    core_req_addr[5] = {same_line ? entry_line[t] : addr_in_bank(0), 6'd0};
    r.core = 3'd5;
    r.id = 3'd6;
    r.op = REQ_RDX;
    r.addr = core_req_addr[5][PA_W-1:6];
    @(negedge clk);
    if (!core_req_ready[5] || !core_srsp_ready[5] || !trk_valid[5])
      fail("request and GrantAck not taken in one cycle");
    finish_cycle();
    handed = ack_now[5];
    freed = same_line ? rel_due[t] : handed + 1;
    if (!req_took[5] || handed != now - 1) fail("GrantAck not handed in the request's cycle");
    repeat (10) cycle();
    if (claim_now[5] != freed)
      fail($sformatf("request claimed at %0d, its entry freed at %0d", claim_now[5], freed));
    if (take_now[0] != freed + (same_line ? 1 : 0) || take_req[0] !== r)
      fail($sformatf("request claimed at %0d reached its bank at %0d", claim_now[5], take_now[0]));
    if (cancels != cancels_before) fail("request cancelled after its GrantAck was taken");
    if (bank_q[5][0].size() != 0) fail("request not issued");
    wait_idle(t);
  endtask

  // one request through the port, with the cycles spent waiting for it
  task automatic send_line(input int c, input int id, input line_addr_t line, input int limit);
    int waited;
    core_req_valid[c] = 1'b1;
    core_req_op[c] = 2'(REQ_RDS);
    core_req_id[c] = TXN_ID_W'(id);
    core_req_addr[c] = {line, 6'd0};
    core_id_out[c][id] = 1'b1;
    waited = 0;
    do begin
      cycle();
      waited++;
    end while (!req_took[c] && waited < limit);
    if (!req_took[c]) fail($sformatf("core %0d: port not ready for ID %0d in %0d cycles", c, id, limit));
    core_req_valid[c] = 1'b0;
  endtask

  task automatic send_one(input int c, input int id, input int bank, input int limit);
    send_line(c, id, addr_in_bank(bank), limit);
  endtask

  // A core with a full response buffer does not hold the bank for the others, and
  // neither does a core whose replay the tracker gave back.
  task automatic left_out_check(input bit given_back, input int id);
    string why;
    int waited;
    why = given_back ? "whose replay was given back" : "whose response buffer is full";
    if (given_back) model_given_back[3] = 1'b1;
    else rsp_full[3] = 1'b1;
    send_one(3, id, 2, 4);
    repeat (4) cycle();
    if (bank_q[3][2].size() != 1) fail($sformatf("request of a core %s taken by its bank", why));
    send_one(5, id, 2, 4);
    waited = 0;
    while (bank_q[5][2].size() != 0 && waited < 6) begin
      cycle();
      waited++;
    end
    if (bank_q[5][2].size() != 0) fail($sformatf("bank held for a core %s", why));
    repeat (20) cycle();
    if (bank_q[3][2].size() != 1) fail($sformatf("request of a core %s taken by its bank", why));
    model_given_back[3] = 1'b0;
    rsp_full[3] = 1'b0;
    repeat (4) cycle();
    if (bank_q[3][2].size() != 0) fail($sformatf("request of a core %s not taken once released", why));
    if (given_back) given_back_left_out++;
    else full_left_out++;
  endtask

  // a write-back of a full core does not hold its bank's write-back pick
  task automatic wb_full_core_check();
    srsp_msg_t m;
    int seen3;
    int seen5;
    int waited;
    seen3 = wb_seen[3];
    seen5 = wb_seen[5];
    rsp_full[3] = 1'b1;
    m.op = SRSP_WBDATA;
    m.id = '0;
    m.tag = '0;
    m.addr = addr_in_bank(2);
    m.data = random_line();
    m.poison = '0;
    m.fault = BEAT_OK;
    m.early = 1'b0;
    send_q[3].push_back(m);
    repeat (8) cycle();
    m.addr = addr_in_bank(2);
    m.data = random_line();
    send_q[5].push_back(m);
    waited = 0;
    while (wb_seen[5] == seen5 && waited < 12) begin
      cycle();
      waited++;
    end
    if (wb_seen[5] == seen5) fail("write-back waited behind that of a full core");
    repeat (20) cycle();
    if (wb_seen[3] != seen3) fail("write-back of a full core taken without a slot");
    rsp_full[3] = 1'b0;
    waited = 0;
    while (wb_seen[3] == seen3 && waited < 12) begin
      cycle();
      waited++;
    end
    if (wb_seen[3] == seen3) fail("write-back not taken once its core had a free line");
    repeat (40) cycle();
    wb_full_passed++;
  endtask

  // requests queued for a busy bank leave the port free for the other banks
  task automatic busy_bank_check();
    int waited;
    bank_open[1] = 1'b0;
    for (int id = 0; id < 5; id++) send_one(2, id, 1, 4);
    send_one(2, 5, 3, 4);
    waited = 0;
    while (bank_q[2][3].size() != 0 && waited < 6) begin
      cycle();
      waited++;
    end
    if (bank_q[2][3].size() != 0) fail("request for an idle bank waited behind a busy bank");
    if (bank_q[2][1].size() != 5)
      fail($sformatf("busy bank took requests, %0d left", bank_q[2][1].size()));
    bank_open[1] = 1'b1;
    repeat (10) cycle();
    if (bank_q[2][1].size() != 0) fail("requests for the busy bank not taken once it opened");
    past_busy_bank++;
  endtask

  // the same ID sent twice back to back: the second is refused as busy
  task automatic duplicate_check();
    trk_idx_t t;
    int cancels_before;
    t = {3'd2, 3'd7};
    cancels_before = cancels;
    core_req_valid[2] = 1'b1;
    core_req_op[2] = 2'(REQ_RDX);
    core_req_id[2] = 3'd7;
    core_req_addr[2] = {addr_in_bank(0), 6'd0};
    core_id_out[2][7] = 1'b1;
    @(negedge clk);
    if (!core_req_ready[2]) fail("idle port not ready");
    sample ();
    @(posedge clk);
    #1;
    now++;
    model_pinned[t] = 1'b1;
    drive();
    core_req_valid[2] = 1'b1;
    core_req_addr[2]  = {addr_in_bank(1), 6'd0};
    repeat (10) cycle();
    if (err_expect.size() != 0 || alloc_q[2].size() != 0)
      fail("back-to-back duplicate not refused");
    // the entry claimed in the duplicate's own cycle is not yet shown busy, and the
    // duplicate is not offered all the same
    if (cancels != cancels_before) fail("back-to-back duplicate offered to a bank");
    model_pinned[t] = 1'b0;
    model_busy[t] = 1'b0;
    core_id_out[2][7] = 1'b0;
  endtask

  initial begin
    now = 0;
    bypass_hits = 0;
    held_reqs = 0;
    full_left_out = 0;
    given_back_left_out = 0;
    wb_full_passed = 0;
    past_busy_bank = 0;
    waited_behind_wb = 0;
    wb_done_count = 0;
    decoys = 0;
    delivered_srsp = 0;
    delivered_req = 0;
    errors_logged = 0;
    mode = 0;
    traffic_on = 1'b0;
    req_traffic_on = 1'b0;
    bank_ready = '1;
    wb_ready = '1;
    trk_ready = '1;
    fwd_ready = '1;
    core_req_op = '0;
    core_req_id = '0;
    core_req_addr = '0;
    core_srsp_op = '0;
    core_srsp_id = '0;
    core_srsp_tag = '0;
    core_srsp_addr = '0;
    core_srsp_beat = '0;
    core_srsp_data = '0;
    core_srsp_poison = '0;
    for (int b = 0; b < NUM_BANKS; b++) evt_data[b] = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      req_seen_bank[c] = 0;
      wb_seen[c] = 0;
    end
    do_reset();

    bypass_check();
    id_checks();
    duplicate_check();
    release_record_check();
    ack_verdict_check(0, 1'b0);
    ack_verdict_check(3, 1'b0);
    ack_verdict_check(0, 1'b1);
    ack_same_cycle_check(1'b0);
    ack_same_cycle_check(1'b1);
    left_out_check(1'b0, 1);
    left_out_check(1'b1, 2);
    wb_full_core_check();
    busy_bank_check();

    traffic_on = 1'b1;
    req_traffic_on = 1'b1;
    for (int i = 0; i < CYCLES; i++) begin
      mode = (i / 600) % 4;
      if (i % 600 == 0) for (int c = 0; c < NUM_CORES; c++) req_seen_bank[c] = 0;
      cycle();
      // all eight cores on bank 0: round-robin shares it evenly
      if (mode == 1 && i % 600 == 599) begin
        int lo;
        int hi;
        lo = req_seen_bank[0];
        hi = req_seen_bank[0];
        for (int c = 1; c < NUM_CORES; c++) begin
          if (req_seen_bank[c] < lo) lo = req_seen_bank[c];
          if (req_seen_bank[c] > hi) hi = req_seen_bank[c];
        end
        if (lo * 2 < hi) fail($sformatf("bank 0 shared unevenly: %0d to %0d", lo, hi));
      end
      if (i == CYCLES / 2) begin
        do_reset();
      end
    end

    // drain
    traffic_on = 1'b0;
    req_traffic_on = 1'b0;
    mode = 0;
    rsp_full = '0;
    model_given_back = '0;
    repeat (300) cycle();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (expect_out[c].size() != 0 || send_q[c].size() != 0)
        fail($sformatf("core %0d: snoop responses stuck (%0d, %0d)", c, expect_out[c].size(), send_q[c].size()));
      if (alloc_q[c].size() != 0) fail($sformatf("core %0d: requests never claimed", c));
      if (pend_valid != '0) fail("bank take not settled");
      for (int b = 0; b < NUM_BANKS; b++)
      if (bank_q[c][b].size() != 0) fail($sformatf("core %0d bank %0d: requests stuck", c, b));
      if (srsp_err_seen[c] != srsp_err_expect[c])
        fail($sformatf("core %0d: %0d beat errors logged, %0d expected", c, srsp_err_seen[c], srsp_err_expect[c]));
    end
    if (err_expect.size() != 0) fail($sformatf("%0d request errors never logged", err_expect.size()));
    if (cancelled.size() != 0) fail($sformatf("%0d cancelled requests never issued", cancelled.size()));
    if (waited_behind_wb == 0 || held_reqs < 2 || decoys == 0 || full_left_out == 0 ||
        given_back_left_out == 0 || wb_full_passed == 0 || past_busy_bank == 0 || cancels < 2 ||
        held_acks < 2 || rel_ended == 0)
      fail($sformatf("corner not reached: behind wb %0d held %0d cancels %0d held GrantAcks %0d",
                     waited_behind_wb, held_reqs, cancels, held_acks));
    finish("io_core_ingress", $sformatf(
           "%0d requests, %0d snoop responses, %0d errors, %0d held, %0d behind a write-back, %0d cancelled and %0d issued again, %0d GrantAcks kept",
           delivered_req, delivered_srsp, errors_logged, held_reqs, waited_behind_wb, cancels,
           reissued, held_acks));
  end

endmodule
