module tb;
  import bd_pkg::*;
  import bd_unit_pkg::*;

  localparam cluster_t CLUSTER = 3'd6;
  localparam epoch_t EPOCH = 2'd3;
  localparam int TIMEOUT = 300000;

  logic clk;
  logic rst_n;
  int   cyc = 0;

  initial run_clock(clk);

  always @(posedge clk) cyc <= cyc + 1;

  bd_cfg_if cfg ();
  bd_fab_rx_if fwd_in ();
  bd_pass_if pass[NUM_BANKS] ();
  bd_evt_if evt[NUM_BANKS] ();
  bd_fwd_data_if fwd_data[NUM_BANKS] ();
  bd_wbb_read_if wbb_rd ();
  bd_snp_if snp[NUM_CORES] ();
  bd_srsp_if srsp[NUM_CORES] ();
  bd_wake_if wake ();
  bd_fab_tx_if rsp_out ();
  bd_fab_tx_if dat_out ();
  bd_lookup_if lookup[NUM_BANKS] ();
  bd_err_if err ();

  bd_fwd dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .fwd_in(fwd_in),
      .pass(pass),
      .evt(evt),
      .fwd_data(fwd_data),
      .wbb_rd(wbb_rd),
      .snp(snp),
      .srsp(srsp),
      .wake(wake),
      .rsp_out(rsp_out),
      .dat_out(dat_out),
      .lookup(lookup),
      .err(err)
  );

  function automatic line_t rand_line();
    line_t l;
    for (int i = 0; i < LINE_W / 32; i++) l[i*32+:32] = $urandom;
    rand_line = l;
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // what the cluster holds for each forwarded line, decided by the test
  typedef enum int {
    S_NOT_HELD,
    S_DATA,
    S_RECALL,
    S_WBB,
    S_ILLEGAL
  } scen_e;

  typedef struct {
    scen_e kind;
    int waits;
    bit dirty;
    logic poison;
    line_t data;
    core_vec_t cores;
    core_snp_op_e snp_op;
    int data_core;
    wbb_idx_t wbb;
    int retires;
    int retire_delay;
    bit refound;
    bit wbb_reading;
    bit wbb_read_hit;
    msg_type_e fwd_type;
    req_tag_t rtag;
    logic [SEQ_W-1:0] seq;
    int fwd;
    bit recalled;
    bit done;
  } scen_t;

  scen_t scen[line_addr_t];
  line_t wbb_line[NUM_WBB];
  logic wbb_poison[NUM_WBB];
  bit wbb_held[NUM_WBB];
  bit wbb_valid[NUM_WBB];
  line_addr_t wbb_addr[NUM_WBB];
  int wbb_retire_at[NUM_WBB];
  int last_evt_cyc[line_addr_t];
  int pass_ready_pct = 90;
  int snp_ready_pct = 80;
  int out_ready_pct = 90;
  int wake_delay_max = 10;
  int answers = 0;
  int recall_hits = 0;

  // expected messages out, by line
  typedef struct {
    msg_type_e msg_type;
    node_t dst;
    grant_e grant;
    bit check_data;
    line_t data;
    logic poison;
  } exp_msg_t;

  exp_msg_t exp_out[line_addr_t][$];

  typedef struct {
    line_addr_t addr;
    int allowed;
  } exp_err_t;

  exp_err_t exp_err[$];
  int err_count = 0;

  function automatic int syn_bit(input syndrome_e s);
    syn_bit = 1 << int'(s);
  endfunction

  task automatic expect_err(input line_addr_t addr, input int allowed);
    exp_err_t e;
    e.addr = addr;
    e.allowed = allowed;
    exp_err.push_back(e);
  endtask

  task automatic expect_msg(input line_addr_t addr, input msg_type_e mt, input node_t dst,
                            input grant_e grant, input bit check_data, input line_t data,
                            input logic poison);
    exp_msg_t m;
    m.msg_type = mt;
    m.dst = dst;
    m.grant = grant;
    m.check_data = check_data;
    m.data = data;
    m.poison = poison;
    exp_out[addr].push_back(m);
  endtask

  // reference: the answers of the forward table
  task automatic expect_answers(input line_addr_t addr);
    scen_t s;
    node_t req_node;
    s = scen[addr];
    req_node = node_t'(s.rtag.cluster);
    case (s.kind)
      S_NOT_HELD:
      expect_msg(addr, (s.fwd_type == MSG_INV) ? MSG_INVACK : MSG_NACKSD, HOME_NODE, GRANT_NONE, 0,
                 '0, 0);
      S_ILLEGAL: expect_err(addr, syn_bit(SYN_FWD_ILLEGAL));
      default: begin
        bit dirty;
        dirty = s.dirty || s.kind == S_WBB || s.data_core >= 0;
        if (s.fwd_type == MSG_INV) expect_msg(addr, MSG_INVACK, HOME_NODE, GRANT_NONE, 0, '0, 0);
        else if (s.fwd_type == MSG_FWDGETS) begin
          expect_msg(addr, MSG_DATA, req_node, GRANT_S, 1, s.data, s.poison);
          if (dirty) expect_msg(addr, MSG_SHWB, HOME_NODE, GRANT_NONE, 1, s.data, s.poison);
          else expect_msg(addr, MSG_SHACK, HOME_NODE, GRANT_NONE, 0, '0, 0);
        end else begin
          expect_msg(addr, MSG_DATA, req_node, dirty ? GRANT_M : GRANT_E, 1, s.data, s.poison);
          expect_msg(addr, MSG_FWDACK, HOME_NODE, GRANT_NONE, 0, '0, 0);
        end
      end
    endcase
  endtask

  // home: forwards in, one at a time, held until taken
  typedef struct {fab_hdr_t hdr;} fwd_msg_t;

  fwd_msg_t fwd_q[$];
  int fwd_sent = 0;

  always @(posedge clk) begin
    if (!rst_n) fwd_in.valid <= 1'b0;
    else begin
      if (fwd_in.valid && fwd_in.ready) fwd_sent++;
      if (!fwd_in.valid || fwd_in.ready) begin
        fwd_in.valid <= (fwd_q.size() > 0);
        if (fwd_q.size() > 0) fwd_in.hdr <= fwd_q.pop_front().hdr;
      end
    end
  end

  logic [SEQ_W-1:0] next_seq = '0;

  function automatic fab_hdr_t fwd_hdr(input msg_type_e mt, input line_addr_t addr,
                                       input req_tag_t rtag, input logic [SEQ_W-1:0] seq);
    fab_hdr_t h;
    h = '0;
    h.msg_type = mt;
    h.src = HOME_NODE;
    h.dst = node_t'(CLUSTER);
    h.addr = addr;
    h.tag = rtag;
    h.seq = seq;
    h.dst_epoch = EPOCH;
    fwd_hdr = h;
  endfunction

  task automatic send_fwd(input scen_t s, input line_addr_t addr);
    send_fwd_seq(s, addr, next_seq);
    next_seq = next_seq + 1'b1;
  endtask

  task automatic send_fwd_seq(input scen_t s, input line_addr_t addr, input logic [SEQ_W-1:0] seq);
    fwd_msg_t m;
    s.seq = seq;
    s.fwd = -1;
    s.recalled = 0;
    s.done = 0;
    s.wbb_reading = 0;
    s.wbb_read_hit = 0;
    scen[addr] = s;
    expect_answers(addr);
    m.hdr = fwd_hdr(s.fwd_type, addr, s.rtag, s.seq);
    fwd_q.push_back(m);
  endtask

  function automatic scen_t rand_scen(input msg_type_e mt);
    scen_t s;
    s.fwd_type = mt;
    s.waits = (urand(0, 3) == 0) ? urand(1, 2) : 0;
    s.dirty = urand(0, 1);
    s.poison = (urand(1, 8) == 1);
    s.data = rand_line();
    s.cores = '0;
    s.snp_op = (mt == MSG_FWDGETS) ? SNP_SHARED : SNP_INV;
    s.data_core = -1;
    s.wbb = wbb_idx_t'(urand(0, NUM_WBB - 1));
    s.retires = (urand(0, 2) == 0) ? urand(1, 2) : 0;
    s.retire_delay = urand(0, 12);
    s.refound = urand(0, 1);
    s.rtag = '0;
    s.rtag.cluster = cluster_t'(urand(0, 7));
    s.rtag.epoch = epoch_t'(urand(0, 3));
    s.rtag.entry = RAC_W'(urand(0, 63));
    s.rtag.gen = GEN_W'(urand(0, 15));
    s.rtag.attempt = ATTEMPT_W'(urand(0, 3));
    case (urand(
        0, 9
    ))
      0, 1: s.kind = S_NOT_HELD;
      2, 3, 4: s.kind = S_DATA;
      5, 6, 7: s.kind = S_RECALL;
      8: s.kind = S_WBB;
      default: s.kind = S_ILLEGAL;
    endcase
    if (mt == MSG_INV && s.kind == S_WBB) s.kind = S_ILLEGAL;
    if (s.kind == S_RECALL) begin
      if (mt == MSG_FWDGETS) begin
        s.cores[urand(0, 7)] = 1'b1;
      end else begin
        s.cores = core_vec_t'($urandom);
        if (s.cores == '0) s.cores[urand(0, 7)] = 1'b1;
      end
      if (mt != MSG_INV) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          if (s.cores[c] && s.data_core < 0 && urand(0, 1)) s.data_core = c;
        end
      end
    end
    if (s.kind == S_WBB) s.dirty = 1;
    rand_scen = s;
  endfunction

  // banks: P0 takes the pass, the result comes two cycles later, the line one after
  typedef struct {
    int due;
    bank_evt_t e;
    bit data;
    fwd_idx_t fwd;
    line_t line;
    logic poison;
    logic dirty;
  } bank_job_t;

  bank_job_t bank_jobs[NUM_BANKS][$];
  logic [NUM_BANKS-1:0] pass_fire;
  pass_t pass_seen[NUM_BANKS];
  int pass_count = 0;
  logic [NUM_FWD-1:0] wake_now;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign pass_fire[b] = pass[b].valid && pass[b].ready;
    assign pass_seen[b] = pass[b].pass;

    always @(posedge clk) pass[b].ready <= (urand(1, 100) <= pass_ready_pct);

    always @(posedge clk) begin
      if (!rst_n) begin
        evt[b].valid <= 1'b0;
        fwd_data[b].valid <= 1'b0;
      end else begin
        evt[b].valid <= 1'b0;
        fwd_data[b].valid <= 1'b0;
        if (bank_jobs[b].size() > 0 && bank_jobs[b][0].due <= cyc + 1) begin
          bank_job_t j;
          j = bank_jobs[b].pop_front();
          if (j.data) begin
            fwd_data[b].valid <= 1'b1;
            fwd_data[b].fwd <= j.fwd;
            fwd_data[b].data <= j.line;
            fwd_data[b].poison <= j.poison;
            fwd_data[b].dirty <= j.dirty;
          end else begin
            evt[b].valid <= 1'b1;
            evt[b].evt   <= j.e;
            last_evt_cyc[j.e.addr] = cyc;
          end
        end
      end
    end
  end

  task automatic bank_decide(input int b, input pass_t p);
    scen_t s;
    bank_job_t j;
    bank_evt_t e;
    if (!scen.exists(p.addr)) begin
      fail("pass for an unknown line");
      return;
    end
    s = scen[p.addr];
    if (s.fwd >= 0 && s.fwd != int'(p.fwd)) fail("pass names another forward entry");
    if (s.wbb_reading) fail("forward offered again while its buffer read is out");
    if (s.wbb_read_hit) fail("forward offered again after its buffer read hit");
    s.fwd = int'(p.fwd);
    if (p.fwd_type != s.fwd_type) fail("pass carries the wrong forward type");
    e = '0;
    e.kind = EVT_FWD_RESULT;
    e.addr = p.addr;
    e.fwd = p.fwd;
    j.due = cyc + 2;
    j.data = 0;
    j.fwd = p.fwd;
    if (p.kind == PASS_FWDDONE) begin
      if (s.kind != S_RECALL || !s.recalled) fail("FWDDONE without a recall");
      if (p.has_data != (s.data_core >= 0)) fail("FWDDONE has_data wrong");
      if (p.has_data && (p.data != s.data || p.poison != s.poison)) fail("FWDDONE line wrong");
      if (p.cores != s.cores) fail("FWDDONE cores wrong");
      e.fwd_result = FWDR_DATA;
      e.dirty = s.dirty || s.data_core >= 0;
      s.done = 1;
    end else if (s.waits > 0) begin
      e.fwd_result = FWDR_WAIT;
      s.waits--;
      fork
        begin
          automatic int f = int'(p.fwd);
          wait_cycles(urand(1, 1 + wake_delay_max));
          @(negedge clk);
          wake_now[f] = 1'b1;
        end
      join_none
    end else begin
      case (s.kind)
        S_NOT_HELD: e.fwd_result = FWDR_NOT_HELD;
        S_ILLEGAL:  e.fwd_result = FWDR_ILLEGAL;
        S_WBB: begin
          // A buffer entry holds one line, so an entry whose line another forward has not read
          // yet is skipped.
          for (int i = 0; i < NUM_WBB && wbb_held[s.wbb]; i++) s.wbb = s.wbb + 1'b1;
          if (wbb_held[s.wbb]) fail("no free write-back buffer entry");
          wbb_held[s.wbb] = 1'b1;
          e.fwd_result = FWDR_WBB;
          e.wbb = s.wbb;
          wbb_valid[s.wbb] = 1'b1;
          wbb_addr[s.wbb] = p.addr;
          wbb_line[s.wbb] = s.data;
          wbb_poison[s.wbb] = s.poison;
          wbb_retire_at[s.wbb] = -1;
          if (s.retires > 0) begin
            wbb_retire_at[s.wbb] = cyc + s.retire_delay;
            s.retires--;
          end
          s.wbb_reading = 1;
        end
        S_RECALL: begin
          e.fwd_result = FWDR_RECALL;
          e.cores = s.cores;
          e.snp_op = s.snp_op;
          s.recalled = 1;
        end
        default: begin
          e.fwd_result = FWDR_DATA;
          e.dirty = s.dirty;
        end
      endcase
    end
    scen[p.addr] = s;
    j.e = e;
    bank_jobs[b].push_back(j);
    if (e.fwd_result == FWDR_DATA && s.fwd_type != MSG_INV) begin
      bank_job_t d;
      d.due = cyc + 3;
      d.data = 1;
      d.fwd = p.fwd;
      d.line = s.data;
      d.poison = s.poison;
      d.dirty = s.dirty || s.data_core >= 0;
      d.e = '0;
      bank_jobs[b].push_back(d);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (pass_fire[b]) begin
          pass_count++;
          bank_decide(b, pass_seen[b]);
        end
      end
    end
  end

  // tracker: wakes a waiting forward once its line is released
  always @(posedge clk) begin
    wake.fwd_wake <= wake_now;
    wake_now = '0;
  end

  // write-back buffer: an entry keeps its line until the WbAck and may then take another line.
  // A read hits only if its entry holds the forward's line.
  int wbb_lat_max = 2;
  int wbb_due = -1;
  wbb_idx_t wbb_idx_q;
  line_addr_t wbb_addr_q;
  int wbb_hits = 0;
  int wbb_misses = 0;
  int wbb_reused = 0;
  int wbb_gone = 0;
  int wbb_refound = 0;

  // the home took the PutM: the line leaves, and another victim may take the entry at once
  task automatic wbb_retire(input int w);
    wbb_retire_at[w] = -1;
    wbb_held[w] = 1'b0;
    wbb_valid[w] = 1'b0;
    if (urand(0, 1)) begin
      wbb_valid[w]  = 1'b1;
      wbb_addr[w]   = {$urandom, 8'ha5};
      wbb_line[w]   = rand_line();
      wbb_poison[w] = 1'b0;
      wbb_reused++;
    end
  endtask

  // a miss sends the forward back to the bank, which finds the line gone or in another entry
  task automatic wbb_missed(input line_addr_t addr);
    scen_t s;
    s = scen[addr];
    s.wbb_reading = 0;
    if (s.refound) begin
      s.data = rand_line();
      s.poison = (urand(1, 8) == 1);
      s.wbb = s.wbb + 1'b1;
      wbb_refound++;
    end else begin
      s.kind = S_NOT_HELD;
      wbb_gone++;
    end
    scen[addr] = s;
    exp_out[addr].delete();
    expect_answers(addr);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      wbb_rd.rsp_valid <= 1'b0;
      wbb_rd.hit <= 1'b0;
      wbb_due = -1;
    end else begin
      for (int w = 0; w < NUM_WBB; w++) begin
        if (wbb_retire_at[w] >= 0 && wbb_retire_at[w] <= cyc) wbb_retire(w);
      end
      wbb_rd.rsp_valid <= 1'b0;
      wbb_rd.hit <= 1'b0;
      if (wbb_due >= 0 && wbb_due <= cyc) begin
        bit hit;
        hit = wbb_valid[wbb_idx_q] && wbb_addr[wbb_idx_q] == wbb_addr_q;
        wbb_rd.rsp_valid <= 1'b1;
        wbb_rd.hit <= hit;
        wbb_rd.data <= wbb_line[wbb_idx_q];
        wbb_rd.poison <= wbb_poison[wbb_idx_q];
        if (hit) begin
          scen[wbb_addr_q].wbb_reading = 0;
          scen[wbb_addr_q].wbb_read_hit = 1;
          wbb_held[wbb_idx_q] = 1'b0;
          wbb_retire_at[wbb_idx_q] = -1;
          wbb_hits++;
        end else begin
          wbb_misses++;
          wbb_missed(wbb_addr_q);
        end
        wbb_due = -1;
      end
      if (wbb_rd.req) begin
        if (wbb_due >= 0) fail("second write-back buffer read while one is out");
        if (!scen.exists(
                wbb_rd.addr
            ) || !scen[wbb_rd.addr].wbb_reading || scen[wbb_rd.addr].wbb != wbb_rd.idx)
          fail($sformatf(
               "buffer read of entry %0d for line %h, which was not given that entry",
               wbb_rd.idx,
               wbb_rd.addr
               ));
        wbb_due = cyc + urand(0, wbb_lat_max);
        wbb_idx_q = wbb_rd.idx;
        wbb_addr_q = wbb_rd.addr;
      end
    end
  end

  // cores: answer every snoop once, after a while
  typedef struct {
    int due;
    srsp_line_t r;
  } srsp_job_t;

  srsp_job_t core_jobs[NUM_CORES][$];
  logic [NUM_CORES-1:0] snp_fire;
  snoop_t snp_seen[NUM_CORES];
  logic [NUM_CORES-1:0] srsp_fire;
  int snoop_count = 0;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    assign snp_fire[c]  = snp[c].valid && snp[c].ready;
    assign snp_seen[c]  = snp[c].snp;
    assign srsp_fire[c] = srsp[c].valid && srsp[c].ready;

    always @(posedge clk) snp[c].ready <= (urand(1, 100) <= snp_ready_pct);

    always @(posedge clk) begin
      if (!rst_n) begin
        srsp[c].valid <= 1'b0;
        core_jobs[c].delete();
      end else begin
        if (srsp[c].valid && srsp[c].ready) begin
          srsp[c].valid <= 1'b0;
          void'(core_jobs[c].pop_front());
        end else if (!srsp[c].valid && core_jobs[c].size() > 0 && core_jobs[c][0].due <= cyc) begin
          srsp[c].valid <= 1'b1;
          srsp[c].srsp  <= core_jobs[c][0].r;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (snp_fire[c]) begin
          snoop_t sn;
          scen_t s;
          srsp_job_t j;
          sn = snp_seen[c];
          snoop_count++;
          if (!scen.exists(sn.addr)) fail("snoop for an unknown line");
          else begin
            s = scen[sn.addr];
            if (!s.cores[c] || sn.op != s.snp_op || !s.recalled)
              fail($sformatf("snoop to core %0d not expected", c));
            j.due = cyc + urand(1, 30);
            j.r = '0;
            j.r.core = core_t'(c);
            j.r.tag = sn.tag;
            j.r.addr = sn.addr;
            if (s.data_core == c) begin
              j.r.op = SRSP_SNPACKDATA;
              j.r.data = s.data;
              j.r.poison = {BEATS{s.poison}};
            end else j.r.op = SRSP_SNPACK;
            core_jobs[c].push_back(j);
            // a repeated answer, or one from a core that was never snooped
            if (urand(0, 7) == 0) begin
              j.due = j.due + urand(1, 5);
              expect_err(sn.addr, syn_bit(SYN_SNP_NOT_PENDING));
              core_jobs[c].push_back(j);
            end
          end
        end
      end
    end
  end

  // fabric out: every message must be one the table gives
  always @(posedge clk) begin
    rsp_out.ready <= (urand(1, 100) <= out_ready_pct);
    dat_out.ready <= (urand(1, 100) <= out_ready_pct);
  end

  task automatic check_out(input fab_hdr_t h, input bit is_dat, input line_t data,
                           input logic poison);
    int hit;
    hit = -1;
    answers++;
    if (!exp_out.exists(h.addr)) begin
      fail($sformatf("answer type %0d for line %h not expected", h.msg_type, h.addr));
      return;
    end
    for (int i = 0; i < exp_out[h.addr].size(); i++) begin
      if (exp_out[h.addr][i].msg_type == h.msg_type) begin
        hit = i;
        break;
      end
    end
    if (hit < 0) begin
      fail($sformatf("answer type %0d for line %h not expected", h.msg_type, h.addr));
      return;
    end
    // the Data to the requester leaves before any other answer for the line
    if (h.msg_type != MSG_DATA) begin
      foreach (exp_out[h.addr][i]) begin
        if (exp_out[h.addr][i].msg_type == MSG_DATA)
          fail($sformatf("answer type %0d for %h ahead of its Data", h.msg_type, h.addr));
      end
    end
    begin
      exp_msg_t m;
      scen_t s;
      m = exp_out[h.addr][hit];
      s = scen[h.addr];
      exp_out[h.addr].delete(hit);
      if (h.dst != m.dst || h.tag != s.rtag || h.src != node_t'(CLUSTER))
        fail($sformatf("answer type %0d for %h: wrong dst or tag", h.msg_type, h.addr));
      if (m.grant != GRANT_NONE && h.grant != m.grant)
        fail($sformatf("Data for %h granted %0d, expected %0d", h.addr, h.grant, m.grant));
      if (h.msg_type == MSG_SHWB && !h.dirty) fail("ShWb without dirty");
      if (m.check_data && (data != m.data || poison != m.poison))
        fail($sformatf("answer type %0d for %h carries the wrong line", h.msg_type, h.addr));
      if (is_dat != (msg_vnet(h.msg_type) == VNET_DAT)) fail("answer on the wrong vnet");
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (rsp_out.valid && rsp_out.ready) check_out(rsp_out.hdr, 0, '0, 0);
      if (dat_out.valid && dat_out.ready) check_out(dat_out.hdr, 1, dat_out.data, dat_out.poison);
    end
  end

  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      int hit;
      hit = -1;
      err_count++;
      foreach (exp_err[i]) begin
        if (exp_err[i].addr == err.rec.addr && (exp_err[i].allowed & syn_bit(
                err.rec.syndrome
            )) != 0) begin
          hit = i;
          break;
        end
      end
      if (err.rec.source != ERR_SRC_FWD) fail("error record from the wrong source");
      if (hit < 0)
        fail($sformatf("unexpected error syndrome %0d addr %h", err.rec.syndrome, err.rec.addr));
      else exp_err.delete(hit);
    end
  end

  // recall lock: a bank looking up a line under recall finds the entry
  line_addr_t lk_addr[NUM_BANKS];
  logic [NUM_BANKS-1:0] lk_hit;
  fwd_idx_t lk_owner[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_lookup
    assign lookup[b].addr = lk_addr[b];
    assign lookup[b].valid = 1'b1;
    assign lk_hit[b] = lookup[b].fwd_hit;
    assign lk_owner[b] = lookup[b].fwd_owner;
  end

  line_addr_t live_addrs[$];

  always @(negedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (live_addrs.size() > 0 && urand(0, 1))
        lk_addr[b] = live_addrs[urand(0, live_addrs.size()-1)];
      else lk_addr[b] = {$urandom, 8'h5a};
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bit exp_hit;
        scen_t s;
        exp_hit = 0;
        if (scen.exists(lk_addr[b])) begin
          s = scen[lk_addr[b]];
          exp_hit = s.recalled && !s.done;
        end
        // the lock is taken with the result and dropped with the final result
        if (exp_hit && !lk_hit[b] && !recall_edge(lk_addr[b]))
          fail($sformatf("line %h under recall not locked", lk_addr[b]));
        if (!exp_hit && lk_hit[b] && !recall_edge(lk_addr[b]))
          fail($sformatf("line %h locked with no recall", lk_addr[b]));
        if (exp_hit && lk_hit[b]) begin
          recall_hits++;
          if (int'(lk_owner[b]) != s.fwd) fail("recall lock names the wrong entry");
        end
      end
    end
  end

  // the testbench flags change when the bank decides, the unit sees the event later
  function automatic bit recall_edge(input line_addr_t addr);
    recall_edge = last_evt_cyc.exists(addr) && (cyc - last_evt_cyc[addr] <= 2);
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < bank_jobs[b].size(); i++) begin
        if (bank_jobs[b][i].e.addr == addr && !bank_jobs[b][i].data) recall_edge = 1;
      end
    end
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    fwd_q.delete();
    wait_cycles(3);
    for (int b = 0; b < NUM_BANKS; b++) bank_jobs[b].delete();
    for (int w = 0; w < NUM_WBB; w++) begin
      wbb_held[w] = 1'b0;
      wbb_valid[w] = 1'b0;
      wbb_retire_at[w] = -1;
    end
    scen.delete();
    exp_out.delete();
    live_addrs.delete();
    next_seq = '0;
    rst_n = 1'b1;
  endtask

  task automatic drain(input int limit);
    int t0;
    bit busy;
    t0 = cyc;
    do begin
      @(posedge clk);
      busy = (fwd_q.size() > 0) || fwd_in.valid;
      foreach (exp_out[a]) if (exp_out[a].size() > 0) busy = 1;
      if (exp_err.size() > 0) busy = 1;
    end while (busy && cyc < t0 + limit);
    wait_cycles(20);
    foreach (exp_out[a]) begin
      if (exp_out[a].size() > 0)
        fail($sformatf("line %h still waits for answer type %0d", a, exp_out[a][0].msg_type));
    end
    if (exp_err.size() > 0) fail($sformatf("%0d errors never reported", exp_err.size()));
  endtask

  function automatic line_addr_t new_addr();
    line_addr_t a;
    do a = {$urandom, $urandom}; while (scen.exists(a));
    new_addr = a;
  endfunction

  task automatic one(input msg_type_e mt, input scen_e kind, input bit dirty, input int waits);
    scen_t s;
    line_addr_t a;
    s = rand_scen(mt);
    s.kind = kind;
    s.dirty = dirty || kind == S_WBB;
    s.waits = waits;
    s.retires = 0;
    if (kind == S_RECALL && s.cores == '0) begin
      s.cores[3] = 1'b1;
      if (mt != MSG_INV) s.data_core = 3;
    end
    a = new_addr();
    live_addrs.push_back(a);
    send_fwd(s, a);
  endtask

  // a forward served from an entry that retires before each of its first reads
  task automatic one_lost(input msg_type_e mt, input int retires, input bit refound);
    scen_t s;
    line_addr_t a;
    s = rand_scen(mt);
    s.kind = S_WBB;
    s.dirty = 1;
    s.waits = 0;
    s.retires = retires;
    s.retire_delay = 0;
    s.refound = refound;
    a = new_addr();
    live_addrs.push_back(a);
    send_fwd(s, a);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg.cluster_id = CLUSTER;
    cfg.epoch = EPOCH;
    cfg.backoff_base = 8'd8;
    cfg.esc_threshold = 4'd4;
    cfg.ecc_inject_valid = 1'b0;
    cfg.ecc_inject_bits = '0;
    wake_now = '0;
    reset_dut();
    wait_cycles(5);
    if (!fwd_in.ready || rsp_out.valid || dat_out.valid || err.valid) fail("not idle after reset");

    // every row of the answer table
    one(MSG_FWDGETS, S_NOT_HELD, 0, 0);
    one(MSG_FWDGETX, S_NOT_HELD, 0, 0);
    one(MSG_INV, S_NOT_HELD, 0, 0);
    one(MSG_FWDGETS, S_DATA, 0, 0);
    one(MSG_FWDGETS, S_DATA, 1, 0);
    one(MSG_FWDGETX, S_DATA, 0, 0);
    one(MSG_FWDGETX, S_DATA, 1, 0);
    one(MSG_INV, S_DATA, 0, 0);
    one(MSG_FWDGETS, S_WBB, 1, 0);
    one(MSG_FWDGETX, S_WBB, 1, 0);
    one(MSG_FWDGETS, S_RECALL, 0, 0);
    one(MSG_FWDGETX, S_RECALL, 0, 0);
    one(MSG_INV, S_RECALL, 0, 0);
    one(MSG_FWDGETS, S_ILLEGAL, 0, 0);
    one(MSG_INV, S_ILLEGAL, 0, 0);
    one(MSG_FWDGETX, S_DATA, 1, 2);
    one(MSG_FWDGETS, S_RECALL, 0, 1);
    drain(5000);

    // buffer reads that miss go back to the bank: NackSD if the line is gone, else a new entry
    begin
      int misses;
      int gone;
      int refound;
      misses = wbb_misses;
      gone = wbb_gone;
      refound = wbb_refound;
      one_lost(MSG_FWDGETS, 1, 0);
      one_lost(MSG_FWDGETX, 1, 0);
      one_lost(MSG_FWDGETS, 1, 1);
      one_lost(MSG_FWDGETX, 2, 1);
      drain(5000);
      if (wbb_misses - misses != 5 || wbb_gone - gone != 2 || wbb_refound - refound != 3)
        fail($sformatf(
             "lost buffer lines: %0d misses, %0d gone, %0d found again, expected 5, 2 and 3",
             wbb_misses - misses,
             wbb_gone - gone,
             wbb_refound - refound
             ));
    end

    // forwards queued for slow buffer reads while their entries retire and are reused
    wbb_lat_max = 8;
    for (int i = 0; i < 3 * NUM_BANKS; i++) begin
      scen_t s;
      line_addr_t a;
      s = rand_scen((i % 2 == 0) ? MSG_FWDGETS : MSG_FWDGETX);
      s.kind = S_WBB;
      s.dirty = 1;
      s.waits = 0;
      s.wbb = '0;
      s.retires = urand(0, 1);
      s.retire_delay = urand(0, 20);
      a = new_addr();
      live_addrs.push_back(a);
      send_fwd(s, a);
    end
    drain(5000);
    wbb_lat_max = 2;

    // sequence window: a replay inside it, a number behind it, one 128 ahead
    begin
      fwd_msg_t m;
      scen_t s;
      line_addr_t a;
      a = new_addr();
      m.hdr = fwd_hdr(MSG_INV, a, '0, next_seq - 1'b1);
      expect_err(a, syn_bit(SYN_SEQ_WINDOW));
      fwd_q.push_back(m);
      a = new_addr();
      m.hdr = fwd_hdr(MSG_INV, a, '0, next_seq + 16'd128);
      expect_err(a, syn_bit(SYN_SEQ_WINDOW));
      fwd_q.push_back(m);
      drain(2000);

      // hold the bank so the next forward stays open, then replay its number
      pass_ready_pct = 0;
      s = rand_scen(MSG_FWDGETX);
      s.kind = S_NOT_HELD;
      s.waits = 0;
      a = new_addr();
      send_fwd(s, a);
      wait_cycles(20);
      m.hdr = fwd_hdr(MSG_FWDGETX, new_addr(), '0, next_seq - 1'b1);
      expect_err(m.hdr.addr, syn_bit(SYN_SEQ_REPLAY));
      fwd_q.push_back(m);
      // the far edge of the window is still legal
      s = rand_scen(MSG_FWDGETX);
      s.kind = S_NOT_HELD;
      s.waits = 0;
      send_fwd_seq(s, new_addr(), next_seq + 16'd126);
      wait_cycles(20);
      pass_ready_pct = 90;
      drain(2000);
      // the numbers skipped above stay open, so start a fresh window
      reset_dut();
    end

    // full handler: sixteen open forwards stop the intake
    pass_ready_pct = 0;
    begin
      int taken;
      taken = fwd_sent;
      for (int i = 0; i < NUM_FWD + 4; i++) one(MSG_FWDGETX, S_NOT_HELD, 0, 0);
      wait_cycles(60);
      if (fwd_in.ready) fail("intake open with every entry busy");
      if (fwd_sent - taken != NUM_FWD)
        fail($sformatf("%0d forwards taken while full, expected %0d", fwd_sent - taken, NUM_FWD));
    end
    pass_ready_pct = 90;
    drain(5000);

    // random forwards with backpressure everywhere
    snp_ready_pct  = 60;
    out_ready_pct  = 60;
    pass_ready_pct = 70;
    for (int n = 0; n < 1500; n++) begin
      scen_t s;
      line_addr_t a;
      case (urand(
          0, 2
      ))
        0: s = rand_scen(MSG_FWDGETS);
        1: s = rand_scen(MSG_FWDGETX);
        default: s = rand_scen(MSG_INV);
      endcase
      a = new_addr();
      live_addrs.push_back(a);
      if (live_addrs.size() > 32) void'(live_addrs.pop_front());
      send_fwd(s, a);
      while (fwd_q.size() > 4) @(posedge clk);
      wait_cycles(urand(0, 3));
    end
    drain(50000);

    // reset with forwards open, then a forward in the first cycle after it
    pass_ready_pct = 0;
    for (int i = 0; i < 6; i++) one(MSG_FWDGETS, S_DATA, 1, 0);
    wait_cycles(30);
    reset_dut();
    pass_ready_pct = 90;
    snp_ready_pct  = 80;
    out_ready_pct  = 90;
    one(MSG_FWDGETX, S_DATA, 1, 0);
    drain(2000);

    if (wbb_hits == 0 || wbb_misses == 0 || wbb_reused == 0)
      fail(
          $sformatf(
          "buffer reads: %0d hits, %0d misses, %0d entries reused", wbb_hits, wbb_misses, wbb_reused
          ));
    $display("forwards %0d, passes %0d, snoops %0d, answers %0d, recall locks seen %0d, errors %0d",
             fwd_sent, pass_count, snoop_count, answers, recall_hits, err_count);
    $display("buffer reads: %0d hits, %0d misses (%0d lines gone, %0d found again)", wbb_hits,
             wbb_misses, wbb_gone, wbb_refound);
    finish("fwd");
  end

  initial begin
    while (cyc <= TIMEOUT) @(posedge clk);
    $fatal(1, "FAIL: timeout");
  end

endmodule
