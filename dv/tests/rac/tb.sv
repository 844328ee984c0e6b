module tb;
  import bd_pkg::*;
  import bd_unit_pkg::*;

  localparam cluster_t CLUSTER = 3'd3;
  localparam epoch_t EPOCH = 2'd2;
  localparam int SPARE_FIRST = 56;
  localparam int TIMEOUT = 400000;
  localparam int RANDOM_PER_WORKER = 50;

  logic clk;
  logic rst_n;
  int   cyc = 0;

  initial run_clock(clk);

  always @(posedge clk) cyc <= cyc + 1;

  bd_cfg_if cfg ();
  bd_evt_if evt[NUM_BANKS] ();
  bd_pass_if fill[NUM_BANKS] ();
  bd_fab_tx_if req_out ();
  bd_fab_tx_if rsp_out ();
  bd_fab_rx_if rsp_in ();
  bd_fab_rx_if dat_in ();
  bd_fab_rx_if dat_port ();
  bd_rsp_if rsp ();
  bd_wake_if wake ();
  bd_err_if err_dat ();
  bd_err_if err_rsp ();
  bd_line_hold_if line_hold ();

  bd_rac dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .evt(evt),
      .fill(fill),
      .req_out(req_out),
      .rsp_out(rsp_out),
      .line_hold(line_hold),
      .rsp_in(rsp_in),
      .dat_port(dat_port),
      .dat_in(dat_in),
      .rsp(rsp),
      .wake(wake),
      .err_dat(err_dat),
      .err_rsp(err_rsp)
  );

  function automatic line_t rand_line();
    line_t l;
    for (int i = 0; i < LINE_W / 32; i++) l[i*32+:32] = $urandom;
    rand_line = l;
  endfunction

  // knobs the phases turn
  int req_ready_pct = 100;
  int ub_ready_pct = 100;
  int fill_ready_pct = 100;
  int rsv_grant_pct = 100;
  logic [NUM_CORES-1:0] core_stall = '0;

  // bank event queues, one event per bank a cycle
  bank_evt_t evq[NUM_BANKS][$];

  logic [NUM_BANKS-1:0] ev_seen;
  bank_evt_t ev_seen_evt[NUM_BANKS];
  logic [NUM_BANKS-1:0] p2_seen;
  bank_evt_t p2_seen_evt[NUM_BANKS];
  logic [NUM_BANKS-1:0] fill_offer;
  pass_t fill_offer_pass[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign ev_seen[b] = evt[b].valid;
    assign ev_seen_evt[b] = evt[b].evt;
    assign p2_seen[b] = evt[b].p2_valid;
    assign p2_seen_evt[b] = evt[b].p2_evt;
    assign fill_offer[b] = fill[b].valid;
    assign fill_offer_pass[b] = fill[b].pass;

    // the bank's P2 decision, registered into its event a cycle later
    always @(posedge clk) begin
      if (!rst_n) begin
        evt[b].p2_valid <= 1'b0;
        evt[b].valid <= 1'b0;
      end else begin
        evt[b].valid <= evt[b].p2_valid;
        evt[b].evt   <= evt[b].p2_evt;
        if (evq[b].size() > 0) begin
          evt[b].p2_valid <= 1'b1;
          evt[b].p2_evt   <= evq[b].pop_front();
        end else evt[b].p2_valid <= 1'b0;
      end
    end

    always @(posedge clk) fill[b].ready <= (urand(1, 100) <= fill_ready_pct);
  end

  function automatic bank_evt_t blank_evt(input evt_kind_e kind);
    bank_evt_t e;
    e = '0;
    e.kind = kind;
    blank_evt = e;
  endfunction

  // fabric monitors
  fab_hdr_t req_seen[NUM_RAC][$];
  int req_cyc[NUM_RAC][$];
  fab_hdr_t ub_seen[NUM_RAC][$];
  int miss_cyc[NUM_RAC];
  int evict_cyc[NUM_RAC];
  pass_t fill_seen[NUM_RAC][$];
  int fill_cyc[NUM_RAC];
  int nack_cyc[NUM_RAC];
  int nack_base[NUM_RAC];
  int dat_cyc[NUM_RAC];
  int req_count = 0;

  always @(posedge clk) begin
    req_out.ready <= (urand(1, 100) <= req_ready_pct);
    rsp_out.ready <= (urand(1, 100) <= ub_ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_out.valid && req_out.ready) begin
        req_seen[req_out.hdr.tag.entry].push_back(req_out.hdr);
        req_cyc[req_out.hdr.tag.entry].push_back(cyc);
        req_count++;
      end
      if (rsp_out.valid && rsp_out.ready) begin
        if (rsp_out.hdr.msg_type != MSG_UNBLOCK) fail("rsp_out carries something else");
        ub_seen[rsp_out.hdr.tag.entry].push_back(rsp_out.hdr);
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_seen[b] && ev_seen_evt[b].kind == EVT_MISS) miss_cyc[ev_seen_evt[b].trk] = cyc;
        if (ev_seen[b] && ev_seen_evt[b].kind == EVT_EVICT_DONE)
          evict_cyc[ev_seen_evt[b].rac] = cyc;
      end
      if (rsp_in.valid && rsp_in.hdr.msg_type == MSG_NACK) begin
        nack_cyc[rsp_in.hdr.tag.entry]  = cyc;
        nack_base[rsp_in.hdr.tag.entry] = int'(cfg.backoff_base);
      end
      if (dat_in.valid) dat_cyc[dat_in.hdr.tag.entry] = cyc;
    end
  end

  logic [NUM_BANKS-1:0] fill_fire;
  rac_idx_t fill_fire_rac[NUM_BANKS];
  int offer_cyc[NUM_RAC];
  int p2_miss_cyc[NUM_RAC];

  // Merges close in the cycle after the owner's line is written or its fill
  // pass is taken. A merge after that is refused, and its reader gets nothing.
  bit closed_model[NUM_RAC];
  bit refused[NUM_TRK];
  bit refused_any[NUM_RAC];
  int refused_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (closed_model[r]) closed_model[r] <= 0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (p2_seen[b] && p2_seen_evt[b].kind == EVT_MISS) p2_miss_cyc[p2_seen_evt[b].trk] = cyc;
        if (ev_seen[b] && ev_seen_evt[b].kind == EVT_MERGE && closed_model[ev_seen_evt[b].owner]) begin
          refused[ev_seen_evt[b].trk] = 1;
          refused_count++;
          refused_any[ev_seen_evt[b].owner] = 1;
          exp_rsp[ev_seen_evt[b].trk].valid = 0;
        end
        if (ev_seen[b] && ev_seen_evt[b].kind == EVT_MISS) closed_model[ev_seen_evt[b].trk] <= 0;
        if (fill_fire[b]) closed_model[fill_fire_rac[b]] <= 1;
      end
      if (rsp.wr_valid) begin
        int t;
        rsp_line_t l;
        l = rsp.wr_line;
        t = {rsp.wr_core, l.id};
        if (exp_rsp[t].valid && exp_rsp[t].owner == t) closed_model[t] <= 1;
      end
    end
  end

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (rst_n && fill_offer[b] && offer_cyc[fill_offer_pass[b].rac] < 0)
        offer_cyc[fill_offer_pass[b].rac] = cyc;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_fill_mon
    assign fill_fire[b] = fill[b].valid && fill[b].ready;
    assign fill_fire_rac[b] = fill[b].pass.rac;

    always @(posedge clk) begin
      if (rst_n && fill[b].valid && fill[b].ready) begin
        if (addr_bank(fill[b].pass.addr) != BANK_W'(b)) fail("fill pass to the wrong bank");
        fill_seen[fill[b].pass.rac].push_back(fill[b].pass);
        fill_cyc[fill[b].pass.rac] = cyc;
      end
    end
  end

  // Unblocks taken from the RAC wait a random time in a stand-in of the
  // fabric out's queue and then leave the port one a cycle, which is reported
  // back to the RAC. Some waits outlast the round trip of the entry's next
  // request, so its answer arrives while the old Unblock is still queued.
  int ub_port_q[$];
  int ub_port_wait = 0;
  bit ub_port_stall = 1'b0;

  always @(posedge clk) begin
    line_hold.unblock_sent <= 1'b0;
    line_hold.unblock_entry <= '0;
    if (!rst_n) begin
      ub_port_q.delete();
    end else begin
      if (rsp_out.valid && rsp_out.ready) ub_port_q.push_back(int'(rsp_out.hdr.tag.entry));
      if (ub_port_wait > 0) begin
        ub_port_wait--;
      end else if (ub_port_q.size() > 0 && !ub_port_stall) begin
        int entry;
        int roll;
        entry = ub_port_q.pop_front();
        line_hold.unblock_sent <= 1'b1;
        line_hold.unblock_entry <= rac_idx_t'(entry);
        roll = urand(1, 100);
        if (roll <= 20) ub_port_wait = urand(1, 12);
        else if (roll <= 24) ub_port_wait = urand(20, 80);
        else ub_port_wait = 0;
      end
    end
  end

  // An entry holds its line at the fabric out from the cycle after its fill is
  // offered until the cycle its Unblock leaves the port. The port lines are
  // drawn from the lines of fills and from random lines.
  bit ub_due[NUM_RAC];
  line_addr_t ub_due_addr[NUM_RAC];
  int line_hold_hits = 0;

  function automatic logic line_due(input line_addr_t addr);
    foreach (ub_due[r]) if (ub_due[r] && ub_due_addr[r] == addr) return 1'b1;
    return 1'b0;
  endfunction

  function automatic line_addr_t port_line();
    int start;
    start = urand(0, NUM_RAC - 1);
    if (urand(0, 2) == 0) return line_addr_t'({$urandom, $urandom});
    for (int i = 0; i < NUM_RAC; i++) begin
      if (ub_due[(start+i)%NUM_RAC]) return ub_due_addr[(start+i)%NUM_RAC];
    end
    return ub_due_addr[start];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (ub_due[r]) begin
        ub_due[r] <= 1'b0;
        ub_due_addr[r] <= '0;
      end
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (fill_offer[b]) begin
          ub_due[fill_offer_pass[b].rac] <= 1'b1;
          ub_due_addr[fill_offer_pass[b].rac] <= fill_offer_pass[b].addr;
        end
      end
      if (line_hold.unblock_sent) ub_due[line_hold.unblock_entry] <= 1'b0;
    end
    line_hold.req_addr <= port_line();
    line_hold.dat_addr <= port_line();
  end

  always @(negedge clk) begin
    if (rst_n) begin
      check(line_hold.req_hold === line_due(line_hold.req_addr), "REQ line hold");
      check(line_hold.dat_hold === line_due(line_hold.dat_addr), "DAT line hold");
      line_hold_hits += int'(line_hold.req_hold) + int'(line_hold.dat_hold);
    end
  end

  // home side drivers: one message a port a cycle, sent when due
  typedef struct {
    fab_hdr_t hdr;
    line_t data;
    logic poison;
    int due;
  } msg_t;

  msg_t rsp_q[$];
  msg_t dat_q[$];

  function automatic int due_index(ref msg_t q[$]);
    due_index = -1;
    foreach (q[i]) begin
      if (q[i].due <= cyc) begin
        due_index = i;
        break;
      end
    end
  endfunction

  // Messages reach the port when due. Like the fabric in, the driver gives
  // the RAC the DAT message on the port and both messages a cycle later.
  logic rsp_port_valid;
  fab_hdr_t rsp_port_hdr;
  line_t dat_port_data;
  logic dat_port_poison;

  always @(posedge clk) begin
    int i;
    if (!rst_n) begin
      rsp_port_valid <= 1'b0;
      dat_port.valid <= 1'b0;
      rsp_in.valid   <= 1'b0;
      dat_in.valid   <= 1'b0;
    end else begin
      rsp_in.valid <= rsp_port_valid;
      rsp_in.hdr <= rsp_port_hdr;
      rsp_in.data <= '0;
      rsp_in.poison <= 1'b0;
      dat_in.valid <= dat_port.valid;
      dat_in.hdr <= dat_port.hdr;
      dat_in.data <= dat_port_data;
      dat_in.poison <= dat_port_poison;
      i = due_index(rsp_q);
      rsp_port_valid <= (i >= 0);
      if (i >= 0) begin
        rsp_port_hdr <= rsp_q[i].hdr;
        rsp_q.delete(i);
      end
      i = due_index(dat_q);
      dat_port.valid <= (i >= 0);
      if (i >= 0) begin
        dat_port.hdr <= dat_q[i].hdr;
        dat_port_data <= dat_q[i].data;
        dat_port_poison <= dat_q[i].poison;
        dat_q.delete(i);
      end
    end
  end

  function automatic fab_hdr_t answer_hdr(
      input msg_type_e msg_type, input int r, input logic [GEN_W-1:0] gen,
      input logic [ATTEMPT_W-1:0] attempt, input line_addr_t addr, input grant_e grant);
    fab_hdr_t h;
    h = '0;
    h.msg_type = msg_type;
    h.src = HOME_NODE;
    h.dst = node_t'(CLUSTER);
    h.addr = addr;
    h.tag.cluster = CLUSTER;
    h.tag.epoch = EPOCH;
    h.tag.entry = rac_idx_t'(r);
    h.tag.gen = gen;
    h.tag.attempt = attempt;
    h.grant = grant;
    answer_hdr = h;
  endfunction

  task automatic send_rsp(input fab_hdr_t h, input int delay);
    msg_t m;
    m.hdr = h;
    m.data = '0;
    m.poison = 1'b0;
    m.due = cyc + delay;
    rsp_q.push_back(m);
  endtask

  task automatic send_dat(input fab_hdr_t h, input line_t data, input logic poison,
                          input int delay);
    msg_t m;
    m.hdr = h;
    m.data = data;
    m.poison = poison;
    m.due = cyc + delay;
    dat_q.push_back(m);
  endtask

  // response buffer model: four lines a core, reserved then written
  logic [RSP_LINES-1:0] slot_rsv[NUM_CORES];
  int slot_free_at[NUM_CORES][RSP_LINES];
  int grant_roll;

  always @(posedge clk) grant_roll <= urand(1, 100);

  always_comb begin
    rsp.rsv_grant = 1'b0;
    rsp.rsv_slot  = '0;
    if (rsp.rsv_valid && !core_stall[rsp.rsv_core] && grant_roll <= rsv_grant_pct) begin
      for (int s = RSP_LINES - 1; s >= 0; s--) begin
        if (!slot_rsv[rsp.rsv_core][s] && slot_free_at[rsp.rsv_core][s] <= cyc) begin
          rsp.rsv_grant = 1'b1;
          rsp.rsv_slot  = RSP_SLOT_W'(s);
        end
      end
    end
  end

  // expected core responses, by tracker entry
  typedef struct {
    bit valid;
    core_rsp_op_e op;
    line_addr_t addr;
    line_t data;
    logic poison;
    bit check_data;
    int owner;
  } exp_rsp_t;

  exp_rsp_t exp_rsp[NUM_TRK];
  int got_rsp[NUM_TRK];
  int rsp_wr_cyc[NUM_TRK];
  int rsp_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        slot_rsv[c] <= '0;
        for (int s = 0; s < RSP_LINES; s++) slot_free_at[c][s] <= 0;
      end
    end else begin
      if (rsp.rsv_valid && rsp.rsv_grant) slot_rsv[rsp.rsv_core][rsp.rsv_slot] <= 1'b1;
      if (rsp.cancel_valid) begin
        if (!slot_rsv[rsp.cancel_core][rsp.cancel_slot]) fail("unreserved slot given back");
        slot_rsv[rsp.cancel_core][rsp.cancel_slot] <= 1'b0;
      end
      if (rsp.wr_valid) begin
        int t;
        rsp_line_t l;
        l = rsp.wr_line;
        t = {rsp.wr_core, l.id};
        rsp_count++;
        if (!slot_rsv[rsp.wr_core][rsp.wr_slot]) fail("response written to an unreserved slot");
        slot_rsv[rsp.wr_core][rsp.wr_slot] <= 1'b0;
        slot_free_at[rsp.wr_core][rsp.wr_slot] <= cyc + urand(2, 4);
        if (!exp_rsp[t].valid) fail($sformatf("response to tracker %0d not expected", t));
        else begin
          if (l.op != exp_rsp[t].op)
            fail($sformatf("tracker %0d got op %0d, expected %0d", t, l.op, exp_rsp[t].op));
          if (l.addr != exp_rsp[t].addr) fail($sformatf("tracker %0d got the wrong address", t));
          if (exp_rsp[t].check_data && l.data != exp_rsp[t].data)
            fail($sformatf("tracker %0d got the wrong data", t));
          if (exp_rsp[t].check_data && l.poison != {BEATS{exp_rsp[t].poison}})
            fail($sformatf("tracker %0d got the wrong poison", t));
          // the fill pass is offered no later than the owner's line is written
          begin
            bit now;
            now = 0;
            for (int b = 0; b < NUM_BANKS; b++)
            if (fill_offer[b] && fill_offer_pass[b].rac == rac_idx_t'(exp_rsp[t].owner)) now = 1;
            if (!now && (offer_cyc[exp_rsp[t].owner] < 0 || offer_cyc[exp_rsp[t].owner] > cyc))
              fail($sformatf("tracker %0d served before its fill pass was offered", t));
          end
          exp_rsp[t].valid = 0;
          got_rsp[t]++;
          rsp_wr_cyc[t] = cyc;
        end
      end
    end
  end

  // error reports: each one must match an injected fault
  typedef struct {
    line_addr_t addr;
    msg_type_e msg_type;
    int allowed;
  } exp_err_t;

  exp_err_t exp_err[$];
  int err_count = 0;

  function automatic int syn_bit(input syndrome_e s);
    syn_bit = 1 << int'(s);
  endfunction

  task automatic take_err(input err_rec_t rec);
    int hit;
    hit = -1;
    err_count++;
    foreach (exp_err[i]) begin
      if (exp_err[i].addr == rec.addr && exp_err[i].msg_type == rec.msg_type &&
          (exp_err[i].allowed & syn_bit(
              rec.syndrome
          )) != 0) begin
        hit = i;
        break;
      end
    end
    if (rec.source != ERR_SRC_RAC) fail("error record from the wrong source");
    if (hit < 0)
      fail($sformatf(
           "unexpected error syndrome %0d type %0d addr %h", rec.syndrome, rec.msg_type, rec.addr));
    else exp_err.delete(hit);
  endtask

  always @(posedge clk) begin
    if (rst_n && err_dat.valid) take_err(err_dat.rec);
    if (rst_n && err_rsp.valid) take_err(err_rsp.rec);
  end

  task automatic expect_err(input line_addr_t addr, input msg_type_e msg_type, input int allowed);
    exp_err_t e;
    e.addr = addr;
    e.msg_type = msg_type;
    e.allowed = allowed;
    exp_err.push_back(e);
  endtask

  // reference: response a fill gives its owner
  function automatic core_rsp_op_e owner_rsp(input msg_type_e ty, input grant_e grant,
                                             input bit has_data, input int readers);
    if (ty == MSG_GETS) owner_rsp = (grant == GRANT_E && readers == 0) ? RSP_DATAE : RSP_DATAS;
    else if (has_data) owner_rsp = RSP_DATAM;
    else owner_rsp = RSP_GRANTX;
  endfunction

  function automatic core_req_op_e pass_op(input msg_type_e ty);
    pass_op = (ty == MSG_GETS) ? REQ_RDS : (ty == MSG_UPG) ? REQ_UPG : REQ_RDX;
  endfunction

  // backoff window for the attempt about to go out
  function automatic int window(input int base, input int attempt, input int threshold);
    int w;
    if (attempt >= threshold) w = base;
    else begin
      w = base;
      for (int i = 1; i < attempt && w < BACKOFF_CAP; i++) w = w * 2;
      if (w > BACKOFF_CAP) w = BACKOFF_CAP;
    end
    if (w == 0) w = 1;
    window = w;
  endfunction

  // tracker entries in use by the testbench
  bit trk_busy[NUM_TRK];
  logic [GEN_W-1:0] gen_model[NUM_RAC];
  int txn_done = 0;
  int req_latency_max = 0;
  int first_req_lat[NUM_RAC];
  int dat_latency_min = 1000;
  int delay_max[int];
  int delay_slack = 1;
  bit check_delay = 1'b0;

  // Reuse of an entry. Its next request leaves once the previous fill is
  // installed and the previous readers have their lines, and may leave before
  // the previous Unblock. Its fill waits until that Unblock has left the port,
  // and the entry's Unblocks carry its generations in order.
  bit fill_open[NUM_RAC];
  bit installed[NUM_RAC];
  bit fill_again[NUM_BANKS];
  logic [GEN_W-1:0] ub_gen[NUM_RAC];
  int ahead_count = 0;
  int early_answer_count = 0;

  function automatic bit reader_waits(input int r);
    rsp_line_t l;
    l = rsp.wr_line;
    foreach (exp_rsp[t]) begin
      if (exp_rsp[t].valid && exp_rsp[t].owner == r &&
          !(rsp.wr_valid && {rsp.wr_core, l.id} == trk_idx_t'(t)))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (fill_open[r]) begin
        fill_open[r] = 0;
        installed[r] = 0;
        ub_gen[r] = '0;
      end
      foreach (fill_again[b]) fill_again[b] = 0;
    end else begin
      if (req_out.valid && req_out.ready && req_out.hdr.tag.attempt == '0) begin
        int r;
        r = int'(req_out.hdr.tag.entry);
        if (fill_open[r]) fail($sformatf("entry %0d sent a request before its fill was installed", r));
        if (reader_waits(r))
          fail($sformatf("entry %0d sent a request while a reader of its last one waited", r));
        if (ub_due[r]) ahead_count++;
      end

      // the next request's answer was taken and waits for this Unblock
      if (line_hold.unblock_sent && wake.rac_filling[line_hold.unblock_entry]) early_answer_count++;

      if (rsp_out.valid && rsp_out.ready) begin
        int r;
        r = int'(rsp_out.hdr.tag.entry);
        if (!installed[r]) fail($sformatf("entry %0d sent Unblock before its fill was installed", r));
        if (rsp_out.hdr.tag.gen != ub_gen[r] + 1'b1)
          fail($sformatf("entry %0d Unblock of generation %0d after that of %0d", r,
                         rsp_out.hdr.tag.gen, ub_gen[r]));
        ub_gen[r] = rsp_out.hdr.tag.gen;
        installed[r] = 0;
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        if (fill_offer[b] && !fill_again[b]) begin
          int r;
          r = int'(fill_offer_pass[b].rac);
          if (ub_due[r])
            fail($sformatf("entry %0d offered a fill before its last Unblock left the port", r));
          fill_open[r] = 1;
        end
        fill_again[b] = fill_offer[b] && !fill_fire[b];
        if (ev_seen[b] && ev_seen_evt[b].kind == EVT_FILL_DONE) begin
          fill_open[ev_seen_evt[b].rac] = 0;
          installed[ev_seen_evt[b].rac] = 1;
        end
      end
    end
  end

  task automatic push_evt(input bank_t b, input bank_evt_t e);
    evq[b].push_back(e);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic evict_later(input bank_t b, input int r, input line_addr_t addr, input int delay);
    fork
      begin
        bank_evt_t v;
        wait_cycles(delay);
        @(negedge clk);
        v = blank_evt(EVT_EVICT_DONE);
        v.trk = trk_idx_t'(r);
        v.rac = rac_idx_t'(r);
        v.addr = addr;
        push_evt(b, v);
      end
    join_none
  endtask

  typedef struct {
    int r;
    msg_type_e ty;
    line_addr_t addr;
    bit victim;
    int victim_delay;
    bit victim_on_data;
    int victim_skew;
    int readers[$];
    int nacks;
    int faults;
    bit dup;
    int late_merge;
    bit skip_miss;
    int install_delay;
  } txn_t;

  // one miss from its event to its Unblock
  task automatic run_txn(input txn_t t);
    bank_t b;
    bank_evt_t e;
    fab_hdr_t h;
    int attempt;
    int thr;
    logic [GEN_W-1:0] gen;
    grant_e grant;
    bit has_data;
    line_t data;
    logic poison;
    int merged;
    int t0;

    b = addr_bank(t.addr);
    thr = int'(cfg.esc_threshold);
    gen_model[t.r] = gen_model[t.r] + 1'b1;
    gen = gen_model[t.r];
    fill_cyc[t.r] = -1;
    offer_cyc[t.r] = -1;
    refused_any[t.r] = 0;
    while (fill_seen[t.r].size() > 0) void'(fill_seen[t.r].pop_front());

    e = blank_evt(EVT_MISS);
    e.trk = trk_idx_t'(t.r);
    e.addr = t.addr;
    e.msg_type = t.ty;
    e.way = way_t'(urand(0, NUM_WAYS - 1));
    e.victim_valid = t.victim;
    if (!t.skip_miss) push_evt(b, e);

    // victim leaves on its own time
    if (t.victim && !t.victim_on_data) evict_later(b, t.r, t.addr, t.victim_delay);

    // readers join while the request is out
    merged = 0;
    foreach (t.readers[i]) begin
      if (i < t.readers.size() - t.late_merge) begin
        bank_evt_t m;
        wait_cycles(urand(0, 6));
        m = blank_evt(EVT_MERGE);
        m.trk = trk_idx_t'(t.readers[i]);
        m.owner = trk_idx_t'(t.r);
        m.addr = t.addr;
        push_evt(b, m);
        merged++;
      end
    end

    // home: Nacks, then the answer
    attempt = 0;
    forever begin
      t0 = cyc;
      while (!(req_seen[t.r].size() > 0 || cyc > t0 + 5000)) @(posedge clk);
      if (req_seen[t.r].size() == 0) begin
        fail($sformatf("entry %0d sent no request", t.r));
        return;
      end
      h  = req_seen[t.r].pop_front();
      t0 = req_cyc[t.r].pop_front();
      if (h.msg_type != t.ty || h.addr != t.addr || h.dst != HOME_NODE)
        fail($sformatf("entry %0d request fields wrong", t.r));
      if (h.tag.cluster != CLUSTER || h.tag.epoch != EPOCH) fail("request tag cluster or epoch");
      if (h.tag.gen != gen || h.tag.attempt != ATTEMPT_W'(attempt))
        fail($sformatf(
             "entry %0d tag gen %0d attempt %0d, expected %0d %0d",
             t.r,
             h.tag.gen,
             h.tag.attempt,
             gen,
             attempt
             ));
      if (h.tag.escalated != (attempt >= thr))
        fail($sformatf("entry %0d attempt %0d escalated %0d", t.r, attempt, h.tag.escalated));
      if (attempt == 0) begin
        first_req_lat[t.r] = t0 - p2_miss_cyc[t.r];
        if (t0 - p2_miss_cyc[t.r] > req_latency_max) req_latency_max = t0 - p2_miss_cyc[t.r];
      end else begin
        int d;
        int w;
        // the window of the base in the cycle the Nack was taken, when the delay is drawn
        d = t0 - nack_cyc[t.r];
        w = window(nack_base[t.r], attempt, thr);
        if (d < 2) fail($sformatf("entry %0d retried %0d cycles after its Nack", t.r, d));
        if (check_delay && d > w + delay_slack)
          fail($sformatf("entry %0d attempt %0d waited %0d, window %0d", t.r, attempt, d, w));
        if (!delay_max.exists(w) || d > delay_max[w]) delay_max[w] = d;
      end

      // faults while the entry waits for this answer: each must be reported and ignored
      for (int f = 0; f < t.faults; f++) begin
        int kind;
        fab_hdr_t bad;
        kind = urand(0, 5);
        case (kind)
          0: begin
            bad = answer_hdr(MSG_DATA, t.r, h.tag.gen + 4'd5, h.tag.attempt, t.addr, GRANT_E);
            expect_err(t.addr, MSG_DATA, syn_bit(SYN_STALE_TAG));
            send_dat(bad, rand_line(), 1'b0, 0);
          end
          1: begin
            bad = answer_hdr(MSG_NACK, t.r, h.tag.gen, h.tag.attempt + 1'b1, t.addr, GRANT_NONE);
            expect_err(t.addr, MSG_NACK, syn_bit(SYN_STALE_TAG));
            send_rsp(bad, 0);
          end
          2: begin
            line_addr_t other;
            other = t.addr ^ line_addr_t'(40'h1_0000_0000);
            bad   = answer_hdr(MSG_DATA, t.r, h.tag.gen, h.tag.attempt, other, GRANT_S);
            expect_err(other, MSG_DATA, syn_bit(SYN_ADDR_MISMATCH));
            send_dat(bad, rand_line(), 1'b0, 0);
          end
          3: begin
            msg_type_e mt;
            mt  = (t.ty == MSG_UPG) ? MSG_WBACK : MSG_GRANTX;
            bad = answer_hdr(mt, t.r, h.tag.gen, h.tag.attempt, t.addr, GRANT_NONE);
            expect_err(t.addr, mt, syn_bit(SYN_UNEXPECTED));
            send_rsp(bad, 0);
          end
          4: begin
            grant_e g;
            g   = (t.ty == MSG_GETS) ? GRANT_M : GRANT_S;
            bad = answer_hdr(MSG_DATA, t.r, h.tag.gen, h.tag.attempt, t.addr, g);
            expect_err(t.addr, MSG_DATA, syn_bit(SYN_UNEXPECTED));
            send_dat(bad, rand_line(), 1'b0, 0);
          end
          default: begin
            int spare;
            line_addr_t other;
            spare = urand(SPARE_FIRST, NUM_RAC - 1);
            other = t.addr ^ line_addr_t'(40'h2_0000_0000);
            bad   = answer_hdr(MSG_NACK, spare, '0, '0, other, GRANT_NONE);
            expect_err(other, MSG_NACK, syn_bit(SYN_NO_ENTRY));
            send_rsp(bad, 0);
          end
        endcase
        wait_cycles(urand(1, 3));
      end

      while (merged != t.readers.size() - t.late_merge) @(posedge clk);
      if (attempt < t.nacks) begin
        send_rsp(answer_hdr(MSG_NACK, t.r, h.tag.gen, h.tag.attempt, t.addr, GRANT_NONE), urand(
                 1, 20));
        attempt++;
        continue;
      end
      break;
    end

    // the answer
    poison = (urand(1, 8) == 1);
    data = rand_line();
    has_data = 1'b1;
    case (t.ty)
      MSG_GETS: grant = (t.readers.size() == 0 && urand(0, 1)) ? GRANT_E : GRANT_S;
      MSG_GETX: grant = urand(0, 1) ? GRANT_M : GRANT_E;
      default: begin
        grant = urand(0, 1) ? GRANT_M : GRANT_E;
        has_data = (urand(0, 2) == 0);
        if (!has_data) grant = GRANT_E;
      end
    endcase
    if (t.readers.size() > 0 && t.ty == MSG_GETS && urand(0, 1)) grant = GRANT_E;

    exp_rsp[t.r].valid = 1;
    exp_rsp[t.r].op = owner_rsp(t.ty, grant, has_data, t.readers.size());
    exp_rsp[t.r].addr = t.addr;
    exp_rsp[t.r].data = data;
    exp_rsp[t.r].poison = has_data && poison;
    exp_rsp[t.r].check_data = has_data;
    exp_rsp[t.r].owner = t.r;
    foreach (t.readers[i]) begin
      exp_rsp[t.readers[i]].valid = 1;
      refused[t.readers[i]] = 0;
      exp_rsp[t.readers[i]].op = RSP_DATAS;
      exp_rsp[t.readers[i]].addr = t.addr;
      exp_rsp[t.readers[i]].data = data;
      exp_rsp[t.readers[i]].poison = poison;
      exp_rsp[t.readers[i]].check_data = 1;
      exp_rsp[t.readers[i]].owner = t.r;
    end

    if (has_data) begin
      int delay;
      delay = t.victim_on_data ? urand(2, 20) : urand(1, 20);
      send_dat(answer_hdr(MSG_DATA, t.r, h.tag.gen, h.tag.attempt, t.addr, grant), data, poison,
               delay);
      if (t.victim && t.victim_on_data) evict_later(b, t.r, t.addr, delay + t.victim_skew - 1);
    end else begin
      send_rsp(answer_hdr(MSG_GRANTX, t.r, h.tag.gen, h.tag.attempt, t.addr, GRANT_NONE), urand(
               1, 20));
    end

    // readers whose merge is still in the bank pipeline when the data lands
    if (t.late_merge > 0) begin
      while (dat_cyc[t.r] < t0) @(posedge clk);
      for (int i = t.readers.size() - t.late_merge; i < t.readers.size(); i++) begin
        bank_evt_t m;
        m = blank_evt(EVT_MERGE);
        m.trk = trk_idx_t'(t.readers[i]);
        m.owner = trk_idx_t'(t.r);
        m.addr = t.addr;
        push_evt(b, m);
      end
    end

    // a duplicate of the answer is a second answer to one attempt
    if (t.dup) begin
      wait_cycles(urand(0, 3));
      if (has_data) begin
        expect_err(t.addr, MSG_DATA, syn_bit(SYN_UNEXPECTED) | syn_bit(SYN_NO_ENTRY) | syn_bit(
                   SYN_STALE_TAG));
        send_dat(answer_hdr(MSG_DATA, t.r, h.tag.gen, h.tag.attempt, t.addr, grant), data, poison,
                 0);
      end else begin
        expect_err(t.addr, MSG_GRANTX, syn_bit(SYN_UNEXPECTED) | syn_bit(SYN_NO_ENTRY) | syn_bit(
                   SYN_STALE_TAG));
        send_rsp(answer_hdr(MSG_GRANTX, t.r, h.tag.gen, h.tag.attempt, t.addr, GRANT_NONE), 0);
      end
    end

    // bank: the fill pass, then its installation
    // A merge still in the bank's queue can land after the answer and be refused,
    // so the pass is judged only once the queue has drained.
    while (evq[b].size() > 0) @(posedge clk);
    wait_cycles(3);
    t0 = cyc;
    while (!(fill_seen[t.r].size() > 0 || cyc > t0 + 20000)) @(posedge clk);
    if (fill_seen[t.r].size() == 0) begin
      fail($sformatf("entry %0d never offered its fill", t.r));
      return;
    end
    begin
      pass_t p;
      core_vec_t cores;
      p = fill_seen[t.r].pop_front();
      cores = '0;
      cores[t.r/8] = 1'b1;
      foreach (t.readers[i]) if (!refused[t.readers[i]]) cores[t.readers[i]/8] = 1'b1;
      if (p.kind != PASS_FILL || p.addr != t.addr || p.trk != trk_idx_t'(t.r) ||
          p.rac != rac_idx_t'(t.r))
        fail($sformatf("entry %0d fill pass names the wrong line or entry", t.r));
      if (p.op != pass_op(t.ty) || p.grant != grant || p.has_data != has_data)
        fail($sformatf("entry %0d fill pass op, grant or has_data wrong", t.r));
      if (p.cores != cores)
        fail($sformatf("entry %0d fill pass cores %b, expected %b", t.r, p.cores, cores));
      if (has_data && (p.data != data || p.poison != poison))
        fail($sformatf("entry %0d fill pass data or poison wrong", t.r));
      if (t.victim && (evict_cyc[t.r] < miss_cyc[t.r] || fill_cyc[t.r] <= evict_cyc[t.r]))
        fail($sformatf("entry %0d filled before its victim was out", t.r));
    end
    wait_cycles(urand(2, 8) + t.install_delay);
    if (ub_seen[t.r].size() != 0) fail($sformatf("entry %0d sent Unblock before FILL_DONE", t.r));
    e = blank_evt(EVT_FILL_DONE);
    e.trk = trk_idx_t'(t.r);
    e.rac = rac_idx_t'(t.r);
    e.addr = t.addr;
    push_evt(b, e);

    // requester side: Unblock and every reader served
    t0 = cyc;
    while (!(ub_seen[t.r].size() > 0 || cyc > t0 + 20000)) @(posedge clk);
    if (ub_seen[t.r].size() == 0) begin
      fail($sformatf("entry %0d sent no Unblock", t.r));
      return;
    end
    h = ub_seen[t.r].pop_front();
    if (h.addr != t.addr || h.tag.gen != gen || h.tag.attempt != ATTEMPT_W'(attempt) ||
        h.tag.entry != rac_idx_t'(t.r) || h.dst != HOME_NODE)
      fail($sformatf("entry %0d Unblock tag wrong", t.r));
    while (exp_rsp[t.r].valid && cyc <= t0 + 20000) @(posedge clk);
    foreach (t.readers[i]) begin
      while (exp_rsp[t.readers[i]].valid && cyc <= t0 + 20000) @(posedge clk);
    end
    if (exp_rsp[t.r].valid) fail($sformatf("entry %0d owner never served", t.r));
    foreach (t.readers[i]) begin
      if (exp_rsp[t.readers[i]].valid) fail($sformatf("reader %0d never served", t.readers[i]));
    end
    if (dat_cyc[t.r] >= 0 && rsp_wr_cyc[t.r] - dat_cyc[t.r] < dat_latency_min && has_data)
      dat_latency_min = rsp_wr_cyc[t.r] - dat_cyc[t.r];

    // a late duplicate finds the entry free
    wait_cycles(4);
    foreach (t.readers[i]) trk_busy[t.readers[i]] = 0;
    trk_busy[t.r] = 0;
    txn_done++;
  endtask

  function automatic txn_t plain(input int r, input msg_type_e ty, input line_addr_t addr);
    txn_t t;
    t.r = r;
    t.ty = ty;
    t.addr = addr;
    t.victim = 0;
    t.victim_delay = 0;
    t.victim_on_data = 0;
    t.victim_skew = 0;
    t.readers = {};
    t.nacks = 0;
    t.faults = 0;
    t.dup = 0;
    t.late_merge = 0;
    t.skip_miss = 0;
    t.install_delay = 0;
    plain = t;
  endfunction

  function automatic line_addr_t rand_addr();
    line_addr_t a;
    a = {$urandom, $urandom};
    rand_addr = a;
  endfunction

  task automatic wait_idle();
    int t0;
    t0 = cyc;
    while (!(rsp_q.size() == 0 && dat_q.size() == 0 || cyc > t0 + 20000)) @(posedge clk);
    wait_cycles(40);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    for (int r = 0; r < NUM_RAC; r++) begin
      gen_model[r] = '0;
      nack_cyc[r] = -1;
      nack_base[r] = 0;
      dat_cyc[r] = -1;
      evict_cyc[r] = -1;
      fill_cyc[r] = -1;
    end
  endtask

  // directed: entry free after its Unblock answers NO_ENTRY
  task automatic probe_free(input int r, input line_addr_t addr);
    expect_err(addr, MSG_DATA, syn_bit(SYN_NO_ENTRY));
    send_dat(answer_hdr(MSG_DATA, r, gen_model[r], '0, addr, GRANT_S), rand_line(), 1'b0, 0);
    wait_cycles(4);
  endtask

  task automatic nacked(input int r, input msg_type_e ty, input line_addr_t addr, input int nacks);
    txn_t s;
    s = plain(r, ty, addr);
    s.nacks = nacks;
    run_txn(s);
  endtask

  task automatic storm(input int r, input msg_type_e ty, input int nacks);
    nacked(r, ty, rand_addr(), nacks);
  endtask

  // The entry's next miss comes as soon as the owner of its last request has
  // its line. The request waits for the fill, installed late, and for the
  // last readers, and then leaves while the last Unblock is held in the RAC
  // (in_rac) or at the port. Its answer is taken and waits until that Unblock
  // has left.
  task automatic reuse_ahead(input txn_t first, input txn_t next, input bit in_rac);
    int r;
    bit asked;
    core_vec_t reader_cores;
    r = first.r;
    first.install_delay = 40;
    next.skip_miss = 1;
    asked = 0;
    reader_cores = '0;
    foreach (first.readers[i]) reader_cores[first.readers[i]/8] = 1'b1;
    offer_cyc[r] = -1;
    core_stall = reader_cores;
    if (in_rac) ub_ready_pct = 0;
    else ub_port_stall = 1'b1;
    fork
      run_txn(first);
      begin
        bank_evt_t e;
        int t0;
        @(posedge clk);
        while (offer_cyc[r] < 0) @(posedge clk);
        wait_cycles(1);

        // a copy of the answer while the entry keeps only its record
        expect_err(first.addr, MSG_DATA, syn_bit(SYN_UNEXPECTED));
        send_dat(answer_hdr(MSG_DATA, r, gen_model[r], '0, first.addr, GRANT_S), rand_line(), 1'b0,
                 0);
        wait_cycles(4);

        e = blank_evt(EVT_MISS);
        e.trk = trk_idx_t'(r);
        e.addr = next.addr;
        e.msg_type = next.ty;
        e.way = way_t'(urand(0, NUM_WAYS - 1));
        push_evt(addr_bank(next.addr), e);

        wait_cycles(30);
        if (req_seen[r].size() != 0)
          fail($sformatf("entry %0d sent its next request before its fill or readers were done", r));
        core_stall = '0;
        t0 = cyc;
        while (req_seen[r].size() == 0 && cyc < t0 + 200) @(posedge clk);
        if (req_seen[r].size() == 0)
          fail($sformatf("entry %0d held its next request for its last Unblock", r));
        else if (!ub_due[r])
          fail($sformatf("the last Unblock of entry %0d left before the next request", r));

        // a copy of the old answer while the new one is awaited
        expect_err(first.addr, MSG_DATA, syn_bit(SYN_STALE_TAG));
        send_dat(answer_hdr(MSG_DATA, r, gen_model[r], '0, first.addr, GRANT_S), rand_line(), 1'b0,
                 0);
        wait_cycles(4);
        asked = 1;
      end
      begin
        while (!asked) @(posedge clk);
        fork
          run_txn(next);
          begin
            int t0;
            t0 = cyc;
            while (!wake.rac_filling[r] && cyc < t0 + 200) @(posedge clk);
            if (!wake.rac_filling[r]) fail($sformatf("entry %0d did not take its answer", r));
            wait_cycles(30);
            if (offer_cyc[r] >= 0) fail($sformatf("entry %0d filled ahead of its last Unblock", r));
            if (!ub_due[r]) fail($sformatf("the last Unblock of entry %0d left too early", r));
            if (in_rac) ub_ready_pct = 100;
            else ub_port_stall = 1'b0;
          end
        join
      end
    join
  endtask

  // random misses, one at a time per worker, many workers at once
  task automatic worker(input int id);
    int last;
    last = -1;
    for (int n = 0; n < RANDOM_PER_WORKER; n++) begin
      txn_t s;
      int   r;
      int   nr;
      int   tries;
      // half the time the worker's last entry goes again, often ahead of its Unblock
      r = (last >= 0 && urand(0, 1) == 0) ? last : urand(0, SPARE_FIRST - 1);
      while (trk_busy[r]) begin
        wait_cycles(1);
        r = urand(0, SPARE_FIRST - 1);
      end
      last = r;
      trk_busy[r] = 1;
      s = plain(r, MSG_GETS, rand_addr());
      case (urand(
          0, 3
      ))
        0: s.ty = MSG_GETX;
        1: s.ty = MSG_UPG;
        default: s.ty = MSG_GETS;
      endcase
      s.victim = (s.ty != MSG_UPG) && urand(0, 1);
      s.victim_delay = urand(0, 60);
      s.nacks = (urand(0, 3) == 0) ? urand(1, 5) : 0;
      s.faults = (urand(0, 9) == 0) ? 1 : 0;
      s.dup = (urand(0, 19) == 0);
      if (s.ty == MSG_GETS) begin
        nr = urand(0, 2);
        for (int i = 0; i < nr; i++) begin
          int rd;
          tries = 0;
          do begin
            rd = urand(0, SPARE_FIRST - 1);
            tries++;
          end while (trk_busy[rd] && tries < 40);
          if (!trk_busy[rd]) begin
            trk_busy[rd] = 1;
            s.readers.push_back(rd);
          end
        end
      end
      run_txn(s);
      wait_cycles(urand(0, 4) + id % 2);
    end
  endtask

  initial begin
    int   seed;
    txn_t t;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < NUM_TRK; i++) begin
      exp_rsp[i].valid = 0;
      refused[i] = 0;
      got_rsp[i] = 0;
      trk_busy[i] = 0;
    end
    for (int r = 0; r < NUM_RAC; r++) begin
      offer_cyc[r]   = -1;
      p2_miss_cyc[r] = 0;
    end
    cfg.cluster_id = CLUSTER;
    cfg.epoch = EPOCH;
    cfg.backoff_base = 8'd8;
    cfg.esc_threshold = 4'd4;
    cfg.ecc_inject_valid = 1'b0;
    cfg.ecc_inject_bits = '0;
    reset_dut();

    // idle: nothing moves
    wait_cycles(10);
    if (req_out.valid || rsp_out.valid || err_dat.valid || err_rsp.valid || wake.rac_filling != '0)
      fail("outputs active with no traffic");

    // GetS with no victim, no readers: request straight from the event
    t = plain(5, MSG_GETS, 40'h12_3456_7890);
    run_txn(t);
    if (req_latency_max != 0)
      fail($sformatf("request left %0d cycles after its P2 decision", req_latency_max));
    $display("read miss: request in the P2 cycle, first write %0d cycles after the data",
             dat_latency_min);
    probe_free(5, t.addr);

    // GetX whose victim leaves after the data: no fill before EVICT_DONE
    t = plain(9, MSG_GETX, 40'h00_0bad_cafe);
    t.victim = 1;
    t.victim_delay = 120;
    t.dup = 1;
    run_txn(t);

    // victim out one cycle before, with, and one cycle after the data
    for (int k = 0; k < 6; k++) begin
      t = plain(33, (k < 3) ? MSG_GETX : MSG_GETS, rand_addr());
      t.victim = 1;
      t.victim_on_data = 1;
      t.victim_skew = k % 3 - 1;
      run_txn(t);
      if (evict_cyc[33] - dat_cyc[33] != t.victim_skew)
        fail($sformatf(
             "victim out %0d cycles after the data, meant %0d",
             evict_cyc[33] - dat_cyc[33],
             t.victim_skew
             ));
    end

    // Upg answered by GrantX, then an Upg answered by Data
    for (int k = 0; k < 6; k++) begin
      t = plain(12, MSG_UPG, rand_addr());
      run_txn(t);
    end

    // ESC_THRESHOLD written in the cycle after three misses are decided in P2:
    // the first goes from P2, the second from its event, the third from R_SEND,
    // and each keeps the escalation its miss was decided with
    cfg.esc_threshold = 4'd0;
    fork
      nacked(36, MSG_GETS, 40'h70_0000_0000, 2);
      nacked(37, MSG_GETX, 40'h70_0000_0001, 2);
      nacked(38, MSG_GETS, 40'h70_0000_0002, 1);
      begin
        do @(negedge clk); while (!(p2_seen[0] && p2_seen_evt[0].trk == 36));
        if (!p2_seen[1] || !p2_seen[2]) fail("the three misses were not decided in one cycle");
        @(negedge clk);
        cfg.esc_threshold = 4'd15;
      end
    join
    if (first_req_lat[36] != 0 || first_req_lat[37] != 1 || first_req_lat[38] != 2)
      fail($sformatf(
           "misses of one P2 cycle sent %0d, %0d and %0d cycles after it, expected 0, 1 and 2",
           first_req_lat[36],
           first_req_lat[37],
           first_req_lat[38]
           ));
    cfg.esc_threshold = 4'd4;
    wait_idle();

    // merged readers, one of them in the same cycle window as the data
    t = plain(17, MSG_GETS, 40'h77_0000_1000);
    t.readers = {2, 30, 45, 63};
    t.late_merge = 1;
    t.victim = 1;
    t.victim_delay = 3;
    run_txn(t);
    probe_free(17, t.addr);

    // every fault class while an entry waits
    t = plain(20, MSG_GETS, 40'h55_5555_5555);
    t.faults = 12;
    t.nacks = 2;
    run_txn(t);
    t = plain(21, MSG_UPG, 40'h44_4444_4440);
    t.faults = 8;
    run_txn(t);
    wait_idle();

    // bad answers on both ports in consecutive cycles: every one is reported
    begin
      int burst_start;
      burst_start = err_count;
      for (int k = 0; k < 16; k++) begin
        line_addr_t a;
        a = 40'h0b_ad00_0000 + line_addr_t'(k);
        expect_err(a, MSG_DATA, syn_bit(SYN_NO_ENTRY));
        send_dat(answer_hdr(MSG_DATA, 50, 4'd1, 4'd0, a, GRANT_E), rand_line(), 1'b0, 2);
        a = 40'h0b_ad10_0000 + line_addr_t'(k);
        expect_err(a, MSG_NACK, syn_bit(SYN_NO_ENTRY));
        send_rsp(answer_hdr(MSG_NACK, 51, 4'd1, 4'd0, a, GRANT_NONE), 2);
      end
      wait_cycles(40);
      if (err_count - burst_start != 32)
        fail($sformatf("%0d of 32 bad answers in a burst were reported", err_count - burst_start));
    end
    wait_idle();

    // Data and Nack for one attempt in one cycle: the Data wins
    begin
      fab_hdr_t h;
      line_t d;
      t = plain(22, MSG_GETX, 40'h33_3333_3330);
      gen_model[22] = gen_model[22] + 1'b1;
      fill_cyc[22] = -1;
      offer_cyc[22] = -1;
      begin
        bank_evt_t e;
        e = blank_evt(EVT_MISS);
        e.trk = 22;
        e.addr = t.addr;
        e.msg_type = MSG_GETX;
        push_evt(addr_bank(t.addr), e);
      end
      while (req_seen[22].size() == 0) @(posedge clk);
      h = req_seen[22].pop_front();
      void'(req_cyc[22].pop_front());
      d = rand_line();
      exp_rsp[22].valid = 1;
      exp_rsp[22].op = RSP_DATAM;
      exp_rsp[22].addr = t.addr;
      exp_rsp[22].data = d;
      exp_rsp[22].poison = 0;
      exp_rsp[22].check_data = 1;
      exp_rsp[22].owner = 22;
      expect_err(t.addr, MSG_NACK, syn_bit(SYN_UNEXPECTED));
      send_dat(answer_hdr(MSG_DATA, 22, h.tag.gen, h.tag.attempt, t.addr, GRANT_M), d, 1'b0, 3);
      send_rsp(answer_hdr(MSG_NACK, 22, h.tag.gen, h.tag.attempt, t.addr, GRANT_NONE), 3);
      while (fill_seen[22].size() == 0) @(posedge clk);
      void'(fill_seen[22].pop_front());
      begin
        bank_evt_t e;
        e = blank_evt(EVT_FILL_DONE);
        e.trk = 22;
        e.rac = 22;
        e.addr = t.addr;
        push_evt(addr_bank(t.addr), e);
      end
      while (ub_seen[22].size() == 0) @(posedge clk);
      void'(ub_seen[22].pop_front());
      while (exp_rsp[22].valid) @(posedge clk);
    end
    wait_idle();

    // entry reused while its Unblock is held in the RAC, then at the port
    begin
      txn_t next;
      t = plain(30, MSG_GETS, 40'h01_0101_0100);
      t.readers = {4, 11, 45};
      next = plain(30, MSG_GETX, 40'h02_0202_0200);
      reuse_ahead(t, next, 1'b1);
      t = plain(30, MSG_GETS, 40'h01_0101_0140);
      t.readers = {4, 11, 45};
      next = plain(30, MSG_GETS, 40'h02_0202_0240);
      reuse_ahead(t, next, 1'b0);
      for (int k = 0; k < 4; k++) begin
        t = plain(30, (k % 2 == 0) ? MSG_GETX : MSG_GETS, rand_addr());
        if (t.ty == MSG_GETS) t.readers = {12};
        next = plain(30, MSG_UPG, rand_addr());
        reuse_ahead(t, next, k < 2);
      end
      wait_idle();
    end

    // A copy of the previous Data on the port in the cycle after the next miss
    // leaves from P2 finds the entry still on its old tag and is dropped.
    begin
      line_addr_t old_addr;
      bank_evt_t  e;
      t = plain(31, MSG_GETS, 40'h03_0303_0300);
      run_txn(t);
      old_addr = t.addr;
      wait_idle();
      e = blank_evt(EVT_MISS);
      e.trk = 31;
      e.addr = 40'h04_0404_0400;
      e.msg_type = MSG_GETX;
      push_evt(addr_bank(e.addr), e);
      expect_err(old_addr, MSG_DATA, syn_bit(SYN_STALE_TAG) | syn_bit(SYN_UNEXPECTED) | syn_bit(
                 SYN_NO_ENTRY));
      send_dat(answer_hdr(MSG_DATA, 31, gen_model[31], 4'd0, old_addr, GRANT_E), rand_line(), 1'b0,
               1);
      t = plain(31, MSG_GETX, 40'h04_0404_0400);
      t.skip_miss = 1;
      run_txn(t);
      wait_idle();
    end

    // Nack storm with growth up to the cap: base 64, no escalation
    reset_dut();
    cfg.backoff_base = 8'd64;
    cfg.esc_threshold = 4'd15;
    check_delay = 1'b1;
    delay_slack = 1 + 4;
    delay_max.delete();
    fork
      storm(1, MSG_GETX, 12);
      storm(9, MSG_GETX, 12);
      storm(17, MSG_GETX, 12);
      storm(25, MSG_GETX, 12);
    join
    foreach (delay_max[w]) $display("backoff window %0d: longest wait %0d", w, delay_max[w]);
    if (!delay_max.exists(BACKOFF_CAP)) fail("no retry used the capped window");
    else if (delay_max[BACKOFF_CAP] <= 128) fail("capped window never went past 128");
    if (delay_max.exists(512)) fail("window went past the cap");

    // all eight cores Nacked: escalation at the threshold, then the base window
    cfg.backoff_base = 8'd16;
    cfg.esc_threshold = 4'd3;
    delay_slack = 1 + 8;
    delay_max.delete();
    fork
      storm(2, MSG_GETS, 9);
      storm(10, MSG_GETS, 9);
      storm(18, MSG_GETS, 9);
      storm(26, MSG_GETS, 9);
      storm(34, MSG_GETS, 9);
      storm(42, MSG_GETS, 9);
      storm(50, MSG_GETS, 9);
      storm(58, MSG_GETS, 9);
    join
    foreach (delay_max[w]) $display("escalation, window %0d: longest wait %0d", w, delay_max[w]);
    if (delay_max.exists(64) || delay_max.exists(128)) fail("escalated entry kept doubling");
    wait_idle();

    // BACKOFF_BASE written in the cycle after a Nack's delay is drawn, then in
    // the cycle of the draw: each retry keeps the window of the value it was
    // drawn with
    cfg.backoff_base = 8'd214;
    cfg.esc_threshold = 4'd2;
    delay_slack = 1;
    delay_max.delete();
    fork
      nacked(44, MSG_GETS, 40'h21_4083_0000, 8);
      begin
        for (int k = 0; k < 8; k++) begin
          do @(negedge clk);
          while (!(rsp_in.valid && rsp_in.hdr.msg_type == MSG_NACK && rsp_in.hdr.tag.entry == 44));
          if (k < 5) begin
            @(negedge clk);
            cfg.backoff_base = 8'd83;
          end else begin
            cfg.backoff_base = 8'd214;
          end
          do @(negedge clk); while (!(req_out.valid && req_out.ready && req_out.hdr.tag.entry == 44));
          cfg.backoff_base = (k < 4) ? 8'd214 : 8'd83;
        end
      end
    join
    foreach (delay_max[w]) $display("base written after the draw, window %0d: longest wait %0d", w,
                                    delay_max[w]);
    if (!delay_max.exists(214)) fail("no retry was drawn from the window of 214");
    else if (delay_max[214] <= 84) fail("no retry waited past the window of the later base");
    check_delay = 1'b0;
    wait_idle();

    // random traffic with backpressure everywhere and faults
    cfg.backoff_base = 8'd4;
    cfg.esc_threshold = 4'd4;
    req_ready_pct = 70;
    ub_ready_pct = 60;
    fill_ready_pct = 75;
    rsv_grant_pct = 70;
    fork
      worker(0);
      worker(1);
      worker(2);
      worker(3);
      worker(4);
      worker(5);
      worker(6);
      worker(7);
      worker(8);
      worker(9);
      worker(10);
      worker(11);
      begin
        for (int n = 0; n < 20; n++) begin
          wait_cycles(300);
          core_stall = (n % 2 == 0) ? NUM_CORES'($urandom) : '0;
        end
      end
    join
    core_stall = '0;
    wait_idle();

    if (exp_err.size() != 0) fail($sformatf("%0d faults were never reported", exp_err.size()));
    for (int i = 0; i < NUM_TRK; i++) begin
      if (exp_rsp[i].valid) fail($sformatf("tracker %0d still waits for a response", i));
    end
    if (req_out.valid || rsp_out.valid || wake.rac_filling != '0) fail("RAC not idle at the end");

    // reset in mid-traffic: everything in flight is forgotten
    begin
      bank_evt_t e;
      e = blank_evt(EVT_MISS);
      e.trk = 40;
      e.addr = 40'h66_0000_0000;
      e.msg_type = MSG_GETS;
      push_evt(addr_bank(e.addr), e);
      while (req_seen[40].size() == 0) @(posedge clk);
      void'(req_seen[40].pop_front());
      void'(req_cyc[40].pop_front());
      reset_dut();
      if (req_out.valid || rsp_out.valid || wake.rac_filling != '0) fail("state left after reset");
      probe_free(40, e.addr);
      wait_idle();
    end

    $display("transactions %0d, requests %0d, responses %0d, errors reported %0d", txn_done,
             req_count, rsp_count, err_count);
    $display("merges refused after the owner's answer: %0d", refused_count);
    $display("requests ahead of the last Unblock %0d, answers before it left %0d", ahead_count,
             early_answer_count);
    if (ahead_count == 0) fail("no request left ahead of its entry's last Unblock");
    if (early_answer_count == 0) fail("no answer arrived before its entry's last Unblock left");
    if (line_hold_hits < 1000)
      fail($sformatf("lines held at the fabric out only %0d times", line_hold_hits));
    finish("rac", $sformatf("lines held %0d times", line_hold_hits));
  end

  initial begin
    while (cyc <= TIMEOUT) @(posedge clk);
    $fatal(1, "FAIL: timeout");
  end

endmodule
