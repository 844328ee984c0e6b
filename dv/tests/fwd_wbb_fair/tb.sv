module tb;
  import bd_pkg::*;

  localparam cluster_t CLUSTER = 3'd2;
  localparam epoch_t EPOCH = 2'd1;
  localparam int TIMEOUT = 40000;
  localparam int HIGH = NUM_FWD - 1;
  localparam int READ_LATENCY = 6;
  localparam int ROUNDS = 12;
  localparam int BOUND = NUM_FWD - 1;

  logic clk = 1'b0;
  logic rst_n;
  int   cyc = 0;

  always #5 clk = ~clk;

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

  int errors = 0;

  task automatic fail(input string msg);
    $error("[%0d] %s", cyc, msg);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic line_t rand_line();
    line_t l;
    for (int i = 0; i < LINE_W / 32; i++) l[i*32+:32] = $urandom;
    rand_line = l;
  endfunction

  // forwards, one line per entry, spread over the banks
  line_addr_t line_of[NUM_FWD];
  req_tag_t tag_of[NUM_FWD];
  logic [SEQ_W-1:0] next_seq;

  // The caller drops valid after the last forward. Clearing it here would give valid two
  // nonblocking assignments in one time step, the clear and the next forward's set, and
  // the coverage simulator lets the clear win.
  task automatic send_forward(input int n);
    fab_hdr_t hdr;
    hdr = '0;
    hdr.msg_type = MSG_FWDGETX;
    hdr.src = HOME_NODE;
    hdr.dst = node_t'(CLUSTER);
    hdr.addr = line_of[n];
    hdr.tag = tag_of[n];
    hdr.seq = next_seq;
    hdr.dst_epoch = EPOCH;
    next_seq = next_seq + 1'b1;
    fwd_in.valid <= 1'b1;
    fwd_in.hdr   <= hdr;
    do @(posedge clk); while (!fwd_in.ready);
  endtask

  // banks: every pass is answered FWDR_WBB naming the buffer entry of the same number
  typedef struct {
    int due;
    bank_evt_t e;
  } bank_job_t;

  bank_job_t bank_jobs[NUM_BANKS][$];
  int passes = 0;
  logic [NUM_BANKS-1:0] high_result;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign pass[b].ready = 1'b1;
    assign fwd_data[b].valid = 1'b0;
    assign fwd_data[b].fwd = '0;
    assign fwd_data[b].data = '0;
    assign fwd_data[b].poison = 1'b0;
    assign fwd_data[b].dirty = 1'b0;
    assign lookup[b].valid = 1'b0;
    assign lookup[b].addr = '0;
    assign high_result[b] = evt[b].valid && evt[b].evt.fwd == fwd_idx_t'(HIGH);

    always @(posedge clk) begin
      if (!rst_n) begin
        evt[b].valid <= 1'b0;
        bank_jobs[b].delete();
      end else begin
        evt[b].valid <= 1'b0;
        if (pass[b].valid && pass[b].ready) begin
          bank_job_t j;
          passes++;
          if (pass[b].pass.kind != PASS_FWD) fail("pass of the wrong kind");
          if (pass[b].pass.addr != line_of[pass[b].pass.fwd]) fail("pass for the wrong line");
          j.due = cyc + 2;
          j.e = '0;
          j.e.kind = EVT_FWD_RESULT;
          j.e.addr = pass[b].pass.addr;
          j.e.fwd = pass[b].pass.fwd;
          j.e.fwd_result = FWDR_WBB;
          j.e.wbb = wbb_idx_t'(pass[b].pass.fwd);
          bank_jobs[b].push_back(j);
        end
        if (bank_jobs[b].size() > 0 && bank_jobs[b][0].due <= cyc) begin
          bank_job_t j;
          j = bank_jobs[b].pop_front();
          evt[b].valid <= 1'b1;
          evt[b].evt   <= j.e;
        end
      end
    end
  end

  // Write-back buffer: every read misses, so each entry goes back to its bank and returns to
  // the read queue, except the high entry's read after the last round, which hits.
  int due = -1;
  wbb_idx_t read_idx;
  line_addr_t read_addr;
  bit give_hit = 0;
  line_t high_line;
  int others_since = -1;
  int start_cyc = 0;
  int rounds = 0;
  int worst_reads = 0;
  int worst_cycles = 0;
  int reads = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      wbb_rd.rsp_valid <= 1'b0;
      wbb_rd.hit <= 1'b0;
      due = -1;
    end else begin
      wbb_rd.rsp_valid <= 1'b0;
      wbb_rd.hit <= 1'b0;
      if (due >= 0 && due <= cyc) begin
        wbb_rd.rsp_valid <= 1'b1;
        wbb_rd.hit <= give_hit && read_idx == wbb_idx_t'(HIGH);
        wbb_rd.data <= high_line;
        wbb_rd.poison <= 1'b0;
        due = -1;
      end
      if (wbb_rd.req) begin
        reads++;
        if (due >= 0) fail("second buffer read while one is out");
        if (wbb_rd.addr != line_of[wbb_rd.idx]) fail("buffer read for the wrong line");
        due = cyc + READ_LATENCY;
        read_idx = wbb_rd.idx;
        read_addr = wbb_rd.addr;
        if (wbb_rd.idx == wbb_idx_t'(HIGH)) begin
          if (others_since < 0) fail("high entry read without its result");
          else begin
            if (others_since > worst_reads) worst_reads = others_since;
            if (cyc - start_cyc > worst_cycles) worst_cycles = cyc - start_cyc;
            if (others_since > BOUND)
              fail($sformatf("high entry waited behind %0d reads, bound %0d", others_since, BOUND));
            rounds++;
          end
          others_since = -1;
        end else if (others_since >= 0) begin
          others_since++;
          // far past the bound: the entry is starved, stop counting
          if (others_since == 4 * NUM_FWD) begin
            fail($sformatf("high entry not read after %0d reads of other entries", others_since));
            others_since = -1;
          end
        end
      end
      // the high entry waits for a read from the cycle after its result
      if (high_result != '0) begin
        others_since = 0;
        start_cyc = cyc;
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    assign snp[c].ready = 1'b1;
    assign srsp[c].valid = 1'b0;
    assign srsp[c].srsp = '0;
  end

  // answers: only the high entry's Data and FwdAck
  int data_seen = 0;
  int ack_seen = 0;

  assign rsp_out.ready = 1'b1;
  assign dat_out.ready = 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dat_out.valid) begin
        data_seen++;
        if (dat_out.hdr.msg_type != MSG_DATA || dat_out.hdr.addr != line_of[HIGH] ||
            dat_out.hdr.tag != tag_of[HIGH] || dat_out.hdr.grant != GRANT_M)
          fail("Data header wrong");
        if (dat_out.data != high_line || dat_out.poison) fail("Data carries the wrong line");
      end
      if (rsp_out.valid) begin
        ack_seen++;
        if (rsp_out.hdr.msg_type != MSG_FWDACK || rsp_out.hdr.addr != line_of[HIGH] ||
            rsp_out.hdr.dst != HOME_NODE)
          fail("FwdAck header wrong");
        if (data_seen == 0) fail("FwdAck ahead of its Data");
      end
      if (err.valid) fail($sformatf("error report, syndrome %0d", err.rec.syndrome));
    end
  end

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
    wake.fwd_wake = '0;
    fwd_in.valid = 1'b0;
    fwd_in.hdr = '0;
    next_seq = '0;
    high_line = rand_line();
    for (int f = 0; f < NUM_FWD; f++) begin
      line_of[f] = {$urandom, $urandom};
      line_of[f][BANK_W-1:0] = BANK_W'(f);
      tag_of[f] = '0;
      tag_of[f].cluster = cluster_t'(f % 8);
      tag_of[f].entry = RAC_W'(f);
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // the intake fills the lowest free entry, so forward n takes entry n
    for (int f = 0; f < NUM_FWD; f++) send_forward(f);
    fwd_in.valid <= 1'b0;

    while (rounds < ROUNDS && cyc < TIMEOUT / 2) @(posedge clk);
    if (rounds < ROUNDS) fail($sformatf("high entry read in %0d rounds of %0d", rounds, ROUNDS));

    // the stream must have been steady for the bound to mean anything
    if (worst_reads < NUM_FWD / 2)
      fail($sformatf("at most %0d reads ahead of the high entry, the stream was thin", worst_reads));

    give_hit = 1;
    while (ack_seen == 0 && cyc < TIMEOUT) @(posedge clk);
    repeat (20) @(posedge clk);
    if (data_seen != 1 || ack_seen != 1)
      fail($sformatf("high entry answered with %0d Data and %0d FwdAck", data_seen, ack_seen));

    $display("rounds %0d, reads %0d, passes %0d, worst wait %0d reads and %0d cycles (bound %0d reads)",
             rounds, reads, passes, worst_reads, worst_cycles, BOUND);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

  initial begin
    while (cyc <= TIMEOUT) @(posedge clk);
    $fatal(1, "FAIL: timeout");
  end

endmodule
