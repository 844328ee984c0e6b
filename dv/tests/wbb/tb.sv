module tb;
  import bd_pkg::*;
  import bd_unit_pkg::*;

  localparam cluster_t CLUSTER = 3'd5;
  localparam epoch_t EPOCH = 2'd1;
  localparam int TIMEOUT = 200000;

  logic clk;
  logic rst_n;
  int   cyc = 0;

  initial run_clock(clk);

  always @(posedge clk) cyc <= cyc + 1;

  bd_cfg_if cfg ();
  bd_wbb_alloc_if alloc[NUM_BANKS] ();
  bd_lookup_if lookup[NUM_BANKS] ();
  bd_wbb_read_if rd ();
  bd_fab_tx_if dat_out ();
  bd_fab_rx_if rsp_in ();
  bd_wake_if wake ();
  bd_err_if err ();

  bd_wbb dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .alloc(alloc),
      .lookup(lookup),
      .rd(rd),
      .dat_out(dat_out),
      .rsp_in(rsp_in),
      .wake(wake),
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

  // reference view of the buffer: an entry is in use from its claim until its WbAck
  typedef struct {
    bit used;
    bit written;
    bit sent;
    logic [GEN_W-1:0] gen;
    line_addr_t addr;
    line_addr_t old_addr;
    line_t data;
    logic poison;
  } ref_entry_t;

  ref_entry_t ref_e[NUM_WBB];
  int claim_pct = 30;
  logic [NUM_BANKS-1:0] claim_mask = '1;
  int dat_ready_pct = 100;
  int ack_delay_max = 30;
  bit hold_acks = 1'b0;
  int putm_count = 0;
  int retire_count = 0;
  int ack_count = 0;
  int read_count = 0;
  int gnt_count = 0;
  int full_refusals = 0;

  // banks: claim in P2, write two cycles later
  logic [NUM_BANKS-1:0] bank_req;
  logic [NUM_BANKS-1:0] bank_gnt;
  wbb_idx_t bank_gnt_idx[NUM_BANKS];
  logic [NUM_BANKS-1:0] lk_hit;
  wbb_idx_t lk_idx[NUM_BANKS];
  line_addr_t lk_addr[NUM_BANKS];
  logic [NUM_BANKS-1:0] wr_now;
  wbb_idx_t wr_idx_now[NUM_BANKS];
  line_addr_t wr_addr_now[NUM_BANKS];
  line_t wr_data_now[NUM_BANKS];
  logic wr_poison_now[NUM_BANKS];

  typedef struct {
    int due;
    wbb_idx_t idx;
    line_addr_t addr;
    line_t data;
    logic poison;
  } pend_wr_t;

  pend_wr_t pend_wr[NUM_BANKS][$];
  int addr_serial = 0;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_gnt[b] = alloc[b].gnt;
    assign bank_gnt_idx[b] = alloc[b].idx;
    assign alloc[b].req = bank_req[b];
    assign lk_hit[b] = lookup[b].wbb_hit;
    assign lk_idx[b] = lookup[b].wbb_idx;
    assign lookup[b].addr = lk_addr[b];
    assign lookup[b].valid = 1'b1;
    assign wr_now[b] = alloc[b].wr_valid;
    assign wr_idx_now[b] = alloc[b].wr_idx;
    assign wr_addr_now[b] = alloc[b].wr_addr;
    assign wr_data_now[b] = alloc[b].wr_data;
    assign wr_poison_now[b] = alloc[b].wr_poison;

    always @(posedge clk) begin
      if (!rst_n) begin
        bank_req[b] <= 1'b0;
        alloc[b].wr_valid <= 1'b0;
        pend_wr[b].delete();
      end else begin
        // claims
        if (bank_req[b] && bank_gnt[b]) begin
          pend_wr_t w;
          if (ref_e[bank_gnt_idx[b]].used)
            fail($sformatf("entry %0d granted while in use", bank_gnt_idx[b]));
          ref_e[bank_gnt_idx[b]].used = 1;
          ref_e[bank_gnt_idx[b]].written = 0;
          ref_e[bank_gnt_idx[b]].sent = 0;
          ref_e[bank_gnt_idx[b]].gen = ref_e[bank_gnt_idx[b]].gen + 1'b1;
          gnt_count++;
          w.due = cyc + 2;
          w.idx = bank_gnt_idx[b];
          addr_serial++;
          w.addr   = {$urandom, 8'(addr_serial)};
          w.data   = rand_line();
          w.poison = (urand(1, 8) == 1);
          pend_wr[b].push_back(w);
        end
        if (bank_req[b] && !bank_gnt[b]) begin
          int used;
          used = 0;
          foreach (ref_e[e]) used += ref_e[e].used;
          if (used == NUM_WBB) full_refusals++;
        end
        bank_req[b] <= claim_mask[b] && (urand(1, 100) <= claim_pct);

        // writes from P4
        alloc[b].wr_valid <= 1'b0;
        if (pend_wr[b].size() > 0 && pend_wr[b][0].due <= cyc + 1) begin
          pend_wr_t w;
          w = pend_wr[b].pop_front();
          alloc[b].wr_valid <= 1'b1;
          alloc[b].wr_idx <= w.idx;
          alloc[b].wr_addr <= w.addr;
          alloc[b].wr_data <= w.data;
          alloc[b].wr_poison <= w.poison;
        end
      end
    end
  end

  // lookups: half for live lines, half for others; a write arriving now counts
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bit exp_hit;
        wbb_idx_t exp_idx;
        exp_hit = 0;
        exp_idx = '0;
        foreach (ref_e[e]) begin
          if (ref_e[e].used && ref_e[e].written && ref_e[e].addr == lk_addr[b]) begin
            exp_hit = 1;
            exp_idx = wbb_idx_t'(e);
          end
        end
        for (int w = 0; w < NUM_BANKS; w++) begin
          if (wr_now[w] && wr_addr_now[w] == lk_addr[b]) begin
            exp_hit = 1;
            exp_idx = wr_idx_now[w];
          end
        end
        if (lk_hit[b] != exp_hit || (exp_hit && lk_idx[b] != exp_idx))
          fail($sformatf(
               "bank %0d lookup %h: hit %0d idx %0d, expected %0d %0d",
               b,
               lk_addr[b],
               lk_hit[b],
               lk_idx[b],
               exp_hit,
               exp_idx
               ));
      end
      ref_update();
    end
  end

  always @(negedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      int e;
      e = urand(0, NUM_WBB - 1);
      if (wr_now[b] && urand(0, 1)) lk_addr[b] = wr_addr_now[b];
      else if (urand(0, 1) && ref_e[e].written) lk_addr[b] = ref_e[e].addr;
      else if (urand(0, 3) == 0 && pend_wr[b].size() > 0) lk_addr[b] = pend_wr[b][0].addr;
      else lk_addr[b] = {$urandom, 8'hff};
    end
  end

  // home: PutM in, WbAck out
  typedef struct {
    fab_hdr_t hdr;
    int due;
  } ack_t;

  ack_t ack_q[$];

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

  task automatic expect_err(input line_addr_t addr, input msg_type_e msg_type, input int allowed);
    exp_err_t e;
    e.addr = addr;
    e.msg_type = msg_type;
    e.allowed = allowed;
    exp_err.push_back(e);
  endtask

  function automatic fab_hdr_t ack_hdr(input msg_type_e mt, input int idx,
                                       input logic [GEN_W-1:0] gen, input line_addr_t addr);
    fab_hdr_t h;
    h = '0;
    h.msg_type = mt;
    h.src = HOME_NODE;
    h.dst = node_t'(CLUSTER);
    h.addr = addr;
    h.tag.cluster = CLUSTER;
    h.tag.epoch = EPOCH;
    h.tag.entry = RAC_W'(idx);
    h.tag.gen = gen;
    ack_hdr = h;
  endfunction

  task automatic send_ack(input fab_hdr_t h, input int delay);
    ack_t a;
    a.hdr = h;
    a.due = cyc + delay;
    ack_q.push_back(a);
  endtask

  always @(posedge clk) dat_out.ready <= (urand(1, 100) <= dat_ready_pct);

  always @(posedge clk) begin
    if (rst_n && dat_out.valid && dat_out.ready) begin
      int e;
      fab_hdr_t h;
      h = dat_out.hdr;
      e = int'(h.tag.entry);
      putm_count++;
      if (e >= NUM_WBB || !ref_e[e].used || !ref_e[e].written || ref_e[e].sent)
        fail($sformatf("PutM for entry %0d not expected", e));
      else begin
        if (h.msg_type != MSG_PUTM || h.dst != HOME_NODE || !h.dirty || h.addr != ref_e[e].addr ||
            h.tag.cluster != CLUSTER || h.tag.epoch != EPOCH || h.tag.gen != ref_e[e].gen ||
            h.tag.attempt != '0 || h.tag.escalated)
          fail($sformatf("PutM header of entry %0d wrong", e));
        if (dat_out.data != ref_e[e].data || dat_out.poison != ref_e[e].poison)
          fail($sformatf("PutM data of entry %0d wrong", e));
        ref_e[e].sent = 1;
        if (!hold_acks) begin
          // faults, queued ahead of the real acknowledgement: stale, mismatched or repeated acknowledgements
          case (urand(
              0, 15
          ))
            0: begin
              expect_err(h.addr, MSG_WBACK, syn_bit(SYN_STALE_TAG));
              send_ack(ack_hdr(MSG_WBACK, e, h.tag.gen + 4'd3, h.addr), 0);
            end
            1: begin
              line_addr_t other;
              other = h.addr ^ 40'h80_0000_0000;
              expect_err(other, MSG_WBACK, syn_bit(SYN_ADDR_MISMATCH));
              send_ack(ack_hdr(MSG_WBACK, e, h.tag.gen, other), 0);
            end
            2: begin
              expect_err(h.addr, MSG_WBACK, syn_bit(SYN_NO_ENTRY) | syn_bit(SYN_STALE_TAG
                         ) | syn_bit(SYN_UNEXPECTED) | syn_bit(SYN_ADDR_MISMATCH));
              send_ack(ack_hdr(MSG_WBACK, e, h.tag.gen, h.addr), ack_delay_max + 5);
            end
            3: begin
              expect_err(h.addr, MSG_NACK, syn_bit(SYN_UNEXPECTED));
              send_ack(ack_hdr(MSG_NACK, e, h.tag.gen, h.addr), 0);
            end
            4: begin
              expect_err(h.addr, MSG_WBACK, syn_bit(SYN_NO_ENTRY));
              send_ack(ack_hdr(MSG_WBACK, NUM_WBB + urand(0, 40), h.tag.gen, h.addr), 0);
            end
            default: ;
          endcase
          send_ack(ack_hdr(MSG_WBACK, e, h.tag.gen, h.addr), urand(1, ack_delay_max));
        end
      end
    end
  end

  // acknowledgements go out one a cycle once due
  always @(posedge clk) begin
    if (!rst_n) rsp_in.valid <= 1'b0;
    else begin
      int i;
      i = -1;
      foreach (ack_q[k]) begin
        if (ack_q[k].due <= cyc) begin
          i = k;
          break;
        end
      end
      rsp_in.valid <= (i >= 0);
      if (i >= 0) begin
        rsp_in.hdr <= ack_q[i].hdr;
        ack_q.delete(i);
      end
      rsp_in.data   <= '0;
      rsp_in.poison <= 1'b0;
    end
  end

  // an accepted WbAck frees the reference entry and must wake the waiters once
  line_addr_t retire_exp[$];

  task automatic ref_update();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (wr_now[b]) begin
        ref_e[wr_idx_now[b]].old_addr = ref_e[wr_idx_now[b]].addr;
        ref_e[wr_idx_now[b]].written = 1;
        ref_e[wr_idx_now[b]].addr = wr_addr_now[b];
        ref_e[wr_idx_now[b]].data = wr_data_now[b];
        ref_e[wr_idx_now[b]].poison = wr_poison_now[b];
      end
    end
    if (rsp_in.valid && rsp_in.hdr.msg_type == MSG_WBACK) begin
      int e;
      e = int'(rsp_in.hdr.tag.entry);
      if (e < NUM_WBB && ref_e[e].used && ref_e[e].sent && rsp_in.hdr.tag.gen == ref_e[e].gen &&
          rsp_in.hdr.addr == ref_e[e].addr) begin
        ref_e[e].used = 0;
        ref_e[e].written = 0;
        retire_exp.push_back(ref_e[e].addr);
        ack_count++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && wake.wbb_retire) begin
      retire_count++;
      if (retire_exp.size() == 0) fail("retire with no acknowledgement");
      else if (retire_exp.pop_front() != wake.wbb_retire_addr) fail("retire names the wrong line");
    end
  end

  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      int hit;
      hit = -1;
      err_count++;
      foreach (exp_err[i]) begin
        if (exp_err[i].addr == err.rec.addr && exp_err[i].msg_type == err.rec.msg_type &&
            (exp_err[i].allowed & syn_bit(
                err.rec.syndrome
            )) != 0) begin
          hit = i;
          break;
        end
      end
      if (err.rec.source != ERR_SRC_WBB) fail("error record from the wrong source");
      if (hit < 0)
        fail($sformatf(
             "unexpected error syndrome %0d type %0d addr %h",
             err.rec.syndrome,
             err.rec.msg_type,
             err.rec.addr
             ));
      else exp_err.delete(hit);
    end
  end

  // forward handler: reads any entry, one at a time, mostly for the line it holds
  // The read must hit if the entry held the line for the whole wait, and miss if it never did.
  // Across a WbAck or a claim either answer is right, but a hit must carry the line.
  typedef struct {
    int idx;
    line_addr_t addr;
  } read_req_t;

  int read_pct = 10;
  bit read_busy = 0;
  int read_idx;
  line_addr_t read_addr;
  line_t read_data;
  logic read_poison;
  int read_issue;
  bit read_live_seen;
  bit read_dead_seen;
  read_req_t read_todo[$];
  bit read_done;
  bit read_hit;
  int hit_count = 0;
  int miss_count = 0;

  function automatic bit ref_live(input int e, input line_addr_t addr);
    ref_live = ref_e[e].used && ref_e[e].written && ref_e[e].addr == addr;
  endfunction

  task automatic read_watch();
    if (ref_live(read_idx, read_addr)) begin
      read_live_seen = 1;
      read_data = ref_data(read_idx);
      read_poison = ref_poison(read_idx);
    end else read_dead_seen = 1;
  endtask

  always @(posedge clk) begin
    if (rst_n && read_busy) read_watch();
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      rd.req = 1'b0;
      read_busy = 0;
    end else begin
      rd.req = 1'b0;
      if (rd.rsp_valid) begin
        if (!read_busy) fail("read answer with no read");
        else if (rd.hit) begin
          hit_count++;
          if (!read_live_seen)
            fail($sformatf("forward read of entry %0d hit a line it never held", read_idx));
          else if (rd.data != read_data || rd.poison != read_poison)
            fail($sformatf("forward read of entry %0d returned the wrong line", read_idx));
        end else begin
          miss_count++;
          if (!read_dead_seen)
            fail($sformatf("forward read of entry %0d missed a line it held", read_idx));
        end
        read_hit  = rd.hit;
        read_done = 1;
        read_busy = 0;
        read_count++;
      end else if (read_busy && cyc - read_issue > 40) begin
        fail("forward read never answered");
        read_busy = 0;
      end
      if (!read_busy && (read_todo.size() > 0 || urand(1, 100) <= read_pct)) begin
        int e;
        line_addr_t a;
        e = urand(0, NUM_WBB - 1);
        case (urand(
            0, 9
        ))
          0: a = {$urandom, 8'hff};
          1: a = ref_e[e].old_addr;
          default: a = ref_e[e].addr;
        endcase
        if (read_todo.size() > 0) begin
          read_req_t r;
          r = read_todo.pop_front();
          e = r.idx;
          a = r.addr;
        end
        rd.req = 1'b1;
        rd.idx = wbb_idx_t'(e);
        rd.addr = a;
        read_busy = 1;
        read_idx = e;
        read_addr = a;
        read_issue = cyc;
        read_live_seen = 0;
        read_dead_seen = 0;
        read_watch();
      end
    end
  end

  task automatic read_now(input int e, input line_addr_t addr, output bit hit);
    read_req_t r;
    r.idx = e;
    r.addr = addr;
    read_done = 0;
    read_todo.push_back(r);
    while (!read_done) @(negedge clk);
    hit = read_hit;
  endtask

  function automatic line_t ref_data(input int e);
    ref_data = ref_e[e].data;
  endfunction

  function automatic logic ref_poison(input int e);
    ref_poison = ref_e[e].poison;
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    ack_q.delete();
    retire_exp.delete();
    wait_cycles(3);
    foreach (ref_e[e]) begin
      ref_e[e].used = 0;
      ref_e[e].written = 0;
      ref_e[e].sent = 0;
      ref_e[e].gen = '0;
    end
    rst_n = 1'b1;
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
    claim_pct = 0;
    reset_dut();
    wait_cycles(10);
    if (dat_out.valid || err.valid || wake.wbb_retire) fail("outputs active with no traffic");

    // a WbAck for an entry still being claimed is unexpected
    claim_pct = 100;
    while (!bank_gnt[0] || !bank_req[0]) @(posedge clk);
    claim_pct = 0;
    begin
      int e;
      e = int'(bank_gnt_idx[0]);
      @(negedge clk);
      expect_err(40'h12_3456_7800, MSG_WBACK, syn_bit(SYN_UNEXPECTED));
      send_ack(ack_hdr(MSG_WBACK, e, ref_e[e].gen, 40'h12_3456_7800), 0);
    end
    wait_cycles(100);

    // fill the buffer with the home holding every WbAck: claims are refused, forwards still read
    hold_acks = 1'b1;
    claim_pct = 60;
    read_pct  = 30;
    wait_cycles(400);
    begin
      int used;
      used = 0;
      foreach (ref_e[e]) used += ref_e[e].used;
      if (used != NUM_WBB) fail($sformatf("buffer holds %0d entries, expected full", used));
      if (full_refusals == 0) fail("no claim was refused while full");
    end
    claim_pct = 0;
    hold_acks = 1'b0;
    foreach (ref_e[e]) begin
      if (ref_e[e].used && ref_e[e].sent)
        send_ack(ack_hdr(MSG_WBACK, e, ref_e[e].gen, ref_e[e].addr), urand(1, 60));
    end
    wait_cycles(200);

    // random traffic with a slow fabric
    claim_pct = 25;
    dat_ready_pct = 60;
    read_pct = 15;
    wait_cycles(20000);
    claim_pct = 0;
    dat_ready_pct = 100;
    wait_cycles(300);

    // forward reads racing the WbAck of their entry: they hit until it is taken and miss after
    claim_pct = 40;
    ack_delay_max = 2;
    read_pct = 60;
    wait_cycles(3000);
    claim_pct = 0;
    ack_delay_max = 30;
    wait_cycles(300);

    foreach (ref_e[e]) begin
      if (ref_e[e].used) fail($sformatf("entry %0d never retired", e));
    end
    if (exp_err.size() != 0) fail($sformatf("%0d faults were never reported", exp_err.size()));
    if (retire_count != ack_count) fail("retire count differs from WbAck count");

    // one entry through retirement and reuse: only the line it holds now is read
    begin
      int e;
      int claims;
      bit hit;
      line_addr_t first;
      line_addr_t second;
      read_pct = 0;
      hold_acks = 1'b1;
      claim_mask = 1;
      claims = gnt_count;
      claim_pct = 100;
      while (gnt_count == claims) @(negedge clk);
      claim_pct = 0;
      e = -1;
      foreach (ref_e[k]) if (ref_e[k].used && e < 0) e = k;
      while (!ref_e[e].sent) @(negedge clk);
      first = ref_e[e].addr;
      read_now(e, first, hit);
      if (!hit) fail("read of an entry waiting for its WbAck missed");

      send_ack(ack_hdr(MSG_WBACK, e, ref_e[e].gen, first), 0);
      while (ref_e[e].used) @(negedge clk);
      read_now(e, first, hit);
      if (hit) fail("read of a retired entry hit");

      claims = gnt_count;
      claim_pct = 100;
      while (gnt_count == claims) @(negedge clk);
      claim_pct = 0;
      if (!ref_e[e].used) fail("the retired entry was not the one claimed again");
      read_now(e, first, hit);
      if (hit) fail("read of a claimed entry hit the line it held before");

      while (!ref_e[e].sent) @(negedge clk);
      second = ref_e[e].addr;
      read_now(e, first, hit);
      if (hit) fail("read of a reused entry hit the line it held before");
      read_now(e, second, hit);
      if (!hit) fail("read of a reused entry missed its new line");

      send_ack(ack_hdr(MSG_WBACK, e, ref_e[e].gen, second), 0);
      hold_acks  = 1'b0;
      claim_mask = '1;
      read_pct   = 60;
      wait_cycles(50);
      foreach (ref_e[k]) begin
        if (ref_e[k].used) fail($sformatf("entry %0d left in use", k));
      end
    end

    // reset with entries in flight
    claim_pct = 40;
    hold_acks = 1'b1;
    wait_cycles(200);
    claim_pct = 0;
    reset_dut();
    hold_acks = 1'b0;
    wait_cycles(5);
    if (dat_out.valid || wake.wbb_retire) fail("state left after reset");
    expect_err(40'h00_0000_0042, MSG_WBACK, syn_bit(SYN_NO_ENTRY));
    send_ack(ack_hdr(MSG_WBACK, 0, 4'd1, 40'h00_0000_0042), 0);
    claim_pct = 30;
    wait_cycles(2000);
    claim_pct = 0;
    wait_cycles(300);
    foreach (ref_e[e]) begin
      if (ref_e[e].used) fail($sformatf("entry %0d never retired after reset", e));
    end
    if (exp_err.size() != 0) fail($sformatf("%0d faults were never reported", exp_err.size()));

    if (hit_count == 0 || miss_count == 0)
      fail($sformatf("forward reads: %0d hits and %0d misses", hit_count, miss_count));
    $display("claims %0d, PutM %0d, retired %0d, forward reads %0d (%0d hits), errors reported %0d",
             gnt_count, putm_count, retire_count, read_count, hit_count, err_count);
    finish("wbb");
  end

  initial begin
    while (cyc <= TIMEOUT) @(posedge clk);
    $fatal(1, "FAIL: timeout");
  end

endmodule
