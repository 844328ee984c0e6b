module tb;
  import bd_pkg::*;
  import bd_unit_pkg::*;

  localparam int TIMEOUT = 200000;
  localparam int GOAL = 20;

  logic clk;
  logic rst_n;
  int   cyc = 0;

  initial run_clock(clk);

  initial begin
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) cyc <= cyc + 1;

  bd_srsp_if srsp[NUM_CORES] ();
  bd_snp_data_if ctl ();
  line_t pass_data[NUM_BANKS];

  logic [NUM_CORES-1:0] srsp_valid;
  logic [NUM_CORES-1:0] srsp_ready;
  srsp_line_t srsp_msg[NUM_CORES];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    assign srsp[c].valid = srsp_valid[c];
    assign srsp[c].ready = srsp_ready[c];
    assign srsp[c].srsp  = srsp_msg[c];
  end

  bd_snp_data dut (
      .clk(clk),
      .rst_n(rst_n),
      .srsp(srsp),
      .ctl(ctl.data),
      .pass_data(pass_data)
  );

  function automatic line_t rand_line();
    line_t line;
    for (int i = 0; i < LINE_W / 32; i++) line[i*32+:32] = $urandom;
    return line;
  endfunction

  function automatic srsp_line_t rand_msg(input int core);
    srsp_line_t msg;
    msg = '0;
    msg.core = core_t'(core);
    msg.op = SRSP_SNPACKDATA;
    msg.tag = snp_tag_t'($urandom);
    msg.addr = line_addr_t'({$urandom, $urandom});
    msg.data = rand_line();
    return msg;
  endfunction

  // stimulus knobs
  int valid_pct = 50;
  int ready_pct = 50;
  int write_pct = 40;
  int pair_pct = 25;
  int read_pct = 40;
  int follow_pct = 20;
  int load_pct = 95;
  int data_pct = 75;
  int entry_base = 0;
  int entry_span = NUM_TRK;

  // reference model: the last message each core sent and the lines written from them
  line_t sent[NUM_CORES];
  bit unwritten[NUM_CORES];
  line_t lines[trk_idx_t];
  bit read_q = 1'b0;
  bit read_zero_q;
  trk_idx_t read_entry_q;
  line_t read_line_q;
  bit read_fresh_q;
  trk_idx_t written_q;
  bit written_valid_q = 1'b0;
  line_t expect_pass[NUM_BANKS];
  bit expect_known[NUM_BANKS];
  bit load_q = 1'b0;
  bank_t load_bank_q;

  // what the run has reached
  int writes_core[NUM_CORES];
  int writes_entry[NUM_TRK];
  int data_loads_entry[NUM_TRK];
  int data_loads_bank[NUM_BANKS];
  int zero_loads_bank[NUM_BANKS];
  int write_and_capture[NUM_CORES];
  int captures = 0;
  int refused = 0;
  int idle_ready = 0;
  int same_entry = 0;
  int read_after_write = 0;
  int same_bank_runs = 0;
  int unloaded_reads = 0;
  int overwrites = 0;

  function automatic trk_idx_t pick_entry();
    return trk_idx_t'((entry_base + urand(0, entry_span - 1)) % NUM_TRK);
  endfunction

  always @(posedge clk) begin
    bit read_known;
    line_t read_value;
    bit zero;
    bit write;
    int core;
    int cores[$];

    // every bank's pass data against the model
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (expect_known[b]) begin
        checks++;
        if (pass_data[b] !== expect_pass[b]) begin
          fail($sformatf("bank %0d pass data %h, expected %h", b, pass_data[b], expect_pass[b]));
        end
      end
    end

    // read: a line written in the same cycle reads as it was before
    read_known = 1'b0;
    read_value = '0;
    if (ctl.rd_valid && lines.exists(ctl.rd_entry)) begin
      read_known = 1'b1;
      read_value = lines[ctl.rd_entry];
    end
    zero = !read_known;
    if (ctl.rd_valid && ctl.wr_valid && ctl.rd_entry == ctl.wr_entry) begin
      zero = 1'b1;
      same_entry++;
    end
    if (read_q && !ctl.load_valid) unloaded_reads++;

    // load from the read of the cycle before
    if (ctl.load_valid) begin
      if (!read_q) fail("testbench loaded without a read");
      if (ctl.load_data && read_zero_q) fail("testbench loaded data of an unknown line");
      expect_pass[ctl.load_bank] = ctl.load_data ? read_line_q : '0;
      expect_known[ctl.load_bank] = 1'b1;
      if (ctl.load_data) begin
        data_loads_bank[ctl.load_bank]++;
        data_loads_entry[read_entry_q]++;
        if (read_fresh_q) read_after_write++;
      end else begin
        zero_loads_bank[ctl.load_bank]++;
      end
      if (load_q && load_bank_q == ctl.load_bank) same_bank_runs++;
    end

    // write from the core's captured message, before this cycle's capture
    if (ctl.wr_valid) begin
      if (!unwritten[ctl.wr_core]) fail("testbench wrote a core with no new message");
      if (lines.exists(ctl.wr_entry)) overwrites++;
      lines[ctl.wr_entry] = sent[ctl.wr_core];
      unwritten[ctl.wr_core] = 1'b0;
      writes_core[ctl.wr_core]++;
      writes_entry[ctl.wr_entry]++;
      if (srsp_valid[ctl.wr_core] && srsp_ready[ctl.wr_core]) write_and_capture[ctl.wr_core]++;
    end

    // captures
    for (int c = 0; c < NUM_CORES; c++) begin
      if (srsp_valid[c] && srsp_ready[c]) begin
        sent[c] = srsp_msg[c].data;
        unwritten[c] = 1'b1;
        captures++;
      end
      if (srsp_valid[c] && !srsp_ready[c]) refused++;
      if (!srsp_valid[c] && srsp_ready[c]) idle_ready++;
    end

    read_fresh_q = ctl.rd_valid && written_valid_q && ctl.rd_entry == written_q;
    read_q = ctl.rd_valid;
    read_zero_q = zero;
    read_entry_q = ctl.rd_entry;
    read_line_q = read_value;
    written_valid_q = ctl.wr_valid;
    written_q = ctl.wr_entry;
    load_q = ctl.load_valid;
    load_bank_q = ctl.load_bank;

    // next cycle's load, from this cycle's read
    ctl.load_valid <= ctl.rd_valid && urand(1, 100) <= load_pct;
    ctl.load_bank <= bank_t'(urand(0, NUM_BANKS - 1));
    ctl.load_data <= !zero && urand(1, 100) <= data_pct;

    // next cycle's write, of a core whose captured message is not yet written
    cores.delete();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (unwritten[c]) cores.push_back(c);
    end
    write = cores.size() != 0 && urand(1, 100) <= write_pct;
    core = write ? cores[urand(0, cores.size() - 1)] : urand(0, NUM_CORES - 1);
    ctl.wr_valid <= write;
    ctl.wr_core <= core_t'(core);
    ctl.wr_entry <= pick_entry();

    // next cycle's read, at times of the line just written
    ctl.rd_valid <= urand(1, 100) <= read_pct;
    if (ctl.wr_valid && urand(1, 100) <= follow_pct) ctl.rd_entry <= ctl.wr_entry;
    else ctl.rd_entry <= pick_entry();

    // next cycle's messages, with data on every channel whether it is taken or not
    for (int c = 0; c < NUM_CORES; c++) begin
      srsp_valid[c] <= urand(1, 100) <= valid_pct;
      srsp_ready[c] <= urand(1, 100) <= ready_pct;
      srsp_msg[c]   <= rand_msg(c);
    end
    if (write && urand(1, 100) <= pair_pct) begin
      srsp_valid[core] <= 1'b1;
      srsp_ready[core] <= 1'b1;
    end
  end

  function automatic string shortfall();
    string what;
    what = "";
    for (int c = 0; c < NUM_CORES; c++) begin
      if (writes_core[c] < GOAL) what = {what, $sformatf(" writes of core %0d", c)};
      if (write_and_capture[c] < GOAL) what = {what, $sformatf(" write with capture, core %0d", c)};
    end
    for (int e = 0; e < NUM_TRK; e++) begin
      if (writes_entry[e] == 0) what = {what, $sformatf(" write of entry %0d", e)};
      if (data_loads_entry[e] == 0) what = {what, $sformatf(" data load of entry %0d", e)};
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (data_loads_bank[b] < GOAL) what = {what, $sformatf(" data loads of bank %0d", b)};
      if (zero_loads_bank[b] < GOAL) what = {what, $sformatf(" zero loads of bank %0d", b)};
    end
    if (same_entry < GOAL) what = {what, " read and write of one entry"};
    if (read_after_write < GOAL) what = {what, " read after write"};
    if (same_bank_runs < GOAL) what = {what, " loads of one bank back to back"};
    if (unloaded_reads < GOAL) what = {what, " reads without a load"};
    if (overwrites < GOAL) what = {what, " overwrites"};
    if (refused < GOAL || idle_ready < GOAL) what = {what, " channels without a handshake"};
    return what;
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    srsp_valid = '0;
    srsp_ready = '0;
    for (int c = 0; c < NUM_CORES; c++) srsp_msg[c] = rand_msg(c);
    ctl.wr_valid = 1'b0;
    ctl.wr_entry = '0;
    ctl.wr_core = '0;
    ctl.rd_valid = 1'b0;
    ctl.rd_entry = '0;
    ctl.load_valid = 1'b0;
    ctl.load_bank = '0;
    ctl.load_data = 1'b0;

    // every entry, every bank
    repeat (8000) @(posedge clk);

    // a few entries, written and read back to back
    entry_base = urand(0, NUM_TRK - 1);
    entry_span = 3;
    write_pct  = 70;
    read_pct   = 70;
    follow_pct = 50;
    repeat (4000) @(posedge clk);

    // reads without loads, so every bank holds its pass data
    entry_span = NUM_TRK;
    load_pct   = 0;
    repeat (500) @(posedge clk);

    // busy channels, a capture in most cycles
    load_pct  = 80;
    valid_pct = 90;
    ready_pct = 90;
    write_pct = 80;
    pair_pct  = 60;
    repeat (4000) @(posedge clk);

    // random mixes until every case is reached
    while (shortfall() != "") begin
      valid_pct  = urand(10, 100);
      ready_pct  = urand(10, 100);
      write_pct  = urand(10, 100);
      read_pct   = urand(10, 100);
      load_pct   = urand(50, 100);
      data_pct   = urand(0, 100);
      entry_base = urand(0, NUM_TRK - 1);
      entry_span = urand(1, NUM_TRK);
      repeat (1000) @(posedge clk);
    end

    $display("captures %0d, data loads %0d, zero loads %0d, read and write of one entry %0d",
             captures, data_loads_bank.sum(), zero_loads_bank.sum(), same_entry);
    finish("snp_data", $sformatf("%0d cycles", cyc));
  end

  initial begin
    while (cyc <= TIMEOUT) @(posedge clk);
    $fatal(1, "FAIL: timeout, not reached:%s", shortfall());
  end

endmodule
