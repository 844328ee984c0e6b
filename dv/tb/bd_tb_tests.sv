module bd_tb_tests
  import bd_pkg::*;
  import bd_tb_pkg::*;
(
    input logic clk,
    output logic rst_n,
    output logic apb_rst_n,
    output logic por_n,
    output logic model_por_n,
    output logic apb_psel,
    output logic apb_penable,
    output logic apb_pwrite,
    output logic [APB_ADDR_W-1:0] apb_paddr,
    output logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic irq
);

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_BACKOFF_BASE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ESC_THRESHOLD = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_INJECT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CLEAR = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_POP = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_DATA0 = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_DATA1 = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_DATA2 = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_CNT = 12'h080;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4244_4C32;

  typedef struct {
    syndrome_e syndrome;
    int source;
    int msg_type;
    int src_node;
    int core;
    line_addr_t addr;
  } log_record_t;

  int ops = 400;
  int remote_ops = 150;
  int pool_size = 24;
  int pool_conflict = 18;

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // APB3 master
  bit apb_release = 0;

  // Drop PSEL at the falling edge after an access rather than at the edge that ends it. An access
  // that follows at once then assigns PSEL only once in that step, because Verilator keeps the
  // first of two nonblocking assignments that a suspended process makes in one step.
  always @(negedge clk) begin
    if (apb_release) begin
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
      apb_release = 0;
    end
  end

  // The result is taken at the falling edge, where it is settled and still holds at the rising
  // edge that ends the access.
  task automatic apb_complete(input int limit, output int waited, output bit ready,
                              output logic [APB_DATA_W-1:0] rdata, output bit error);
    waited = 0;
    do begin
      @(negedge clk);
      ready = apb_pready;
      rdata = apb_prdata;
      error = apb_pslverr;
      @(posedge clk);
      waited++;
    end while (!ready && waited < limit);
    apb_release = 1;
  endtask

  task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                            output bit error);
    int wait_cycles;
    bit ready;
    apb_release = 0;
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= wdata;
    @(posedge clk);
    apb_penable <= 1'b1;
    apb_complete(1000, wait_cycles, ready, rdata, error);
    if (!ready) fail("apb", $sformatf("no PREADY for address %h", addr));
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           output bit error);
    logic [APB_DATA_W-1:0] unused;
    apb_access(1'b1, addr, data, unused, error);
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                          output bit error);
    apb_access(1'b0, addr, '0, data, error);
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    bit error;
    apb_read(addr, data, error);
    if (error) fail("apb", $sformatf("PSLVERR reading %h", addr));
  endtask

  task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data);
    bit error;
    apb_write(addr, data, error);
    if (error) fail("apb", $sformatf("PSLVERR writing %h", addr));
  endtask

  task automatic reg_expect(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value,
                            input string what);
    logic [APB_DATA_W-1:0] data;
    reg_read(addr, data);
    if (data != value) fail("apb", $sformatf("%s reads %h, expected %h", what, data, value));
  endtask

  task automatic read_counters(output int counts[NUM_ERR_CLASSES]);
    for (int c = 0; c < NUM_ERR_CLASSES; c++) begin
      logic [APB_DATA_W-1:0] data;
      reg_read(REG_CNT + APB_ADDR_W'(4 * c), data);
      counts[c] = int'(data[15:0]);
    end
  endtask

  task automatic pop_log(output log_record_t records[$], output int overflow);
    logic [APB_DATA_W-1:0] status;
    records.delete();
    reg_read(REG_LOG_STATUS, status);
    overflow = int'(status[31:16]);
    for (int i = 0; i < int'(status[4:0]); i++) begin
      logic [APB_DATA_W-1:0] word0;
      logic [APB_DATA_W-1:0] word1;
      logic [APB_DATA_W-1:0] word2;
      log_record_t record;
      reg_read(REG_LOG_DATA0, word0);
      reg_read(REG_LOG_DATA1, word1);
      reg_read(REG_LOG_DATA2, word2);
      if (!word0[31]) fail("apb", $sformatf("log record %0d of %0d is not valid", i, status[4:0]));
      record.syndrome = syndrome_e'(word0[4:0]);
      record.source = int'(word0[10:8]);
      record.msg_type = int'(word0[20:16]);
      record.src_node = int'(word0[27:24]);
      record.core = int'(word0[30:28]);
      record.addr = {word2[7:0], word1};
      records.push_back(record);
      reg_write(REG_LOG_POP, 32'h1);
    end
    reg_expect(REG_LOG_DATA0, '0, "LOG_DATA0 of an empty log");
  endtask

  function automatic void show_record(log_record_t record);
    $display("log: %s source %0d type %0d node %0d core %0d %s", record.syndrome.name(),
             record.source, record.msg_type, record.src_node, record.core, hex_addr(record.addr));
  endfunction

  function automatic string counts_text(int counts[NUM_ERR_CLASSES]);
    string text;
    text = "";
    for (int c = 0; c < NUM_ERR_CLASSES; c++) text = {text, $sformatf(" %0d", counts[c])};
    return text;
  endfunction

  // clean traffic must leave every error counter at zero
  task automatic expect_no_errors_logged();
    int counts[NUM_ERR_CLASSES];
    log_record_t records[$];
    int overflow;
    bit clean;
    read_counters(counts);
    clean = 1;
    foreach (counts[c]) if (counts[c] != 0) clean = 0;
    if (clean) return;
    fail(test_name, $sformatf("errors logged in clean traffic, by class:%s", counts_text(counts)));
    pop_log(records, overflow);
    foreach (records[i]) show_record(records[i]);
  endtask

  // resets
  task automatic wait_open();
    int waited;
    waited = 0;
    while (!req_open && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!req_open) fail("tb", "the REQ ports never opened after reset");
  endtask

  task automatic power_on();
    power_on_release();
    wait_open();
  endtask

  // the whole reset, released without waiting for the REQ ports
  task automatic power_on_release();
    por_n <= 1'b0;
    model_por_n <= 1'b0;
    rst_n <= 1'b0;
    apb_rst_n <= 1'b0;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b0;
    apb_paddr <= '0;
    apb_pwdata <= '0;
    cycles(8);
    por_n <= 1'b1;
    model_por_n <= 1'b1;
    rst_n <= 1'b1;
    apb_rst_n <= 1'b1;
  endtask

  // waiting for agents
  function automatic bit l1_idle(int core);
    return l1_cmd[core].size() == 0 && l1_busy[core] == 0 && l1_wb[core] == 0;
  endfunction

  function automatic bit remote_idle(int index);
    return rc_cmd[index].size() == 0 && rc_busy[index] == 0;
  endfunction

  function automatic bit all_quiet();
    for (int c = 0; c < NUM_CORES; c++) if (!l1_idle(c)) return 0;
    for (int r = 0; r < NUM_REMOTE; r++) if (!remote_idle(r)) return 0;
    return home_busy_lines == 0 && fabric_pending() == 0;
  endfunction

  task automatic wait_quiet(int limit = 40000);
    int waited;
    waited = 0;
    cycles(2);
    while (!all_quiet() && waited < limit) begin
      cycles(4);
      waited += 4;
    end
    if (!all_quiet()) begin
      string text;
      text = "";
      for (int c = 0; c < NUM_CORES; c++)
      if (!l1_idle(c))
        text = {
          text,
          $sformatf(" l1_%0d(cmd %0d busy %0d wb %0d)", c, l1_cmd[c].size(), l1_busy[c], l1_wb[c])
        };
      for (int r = 0; r < NUM_REMOTE; r++)
      if (!remote_idle(r)) text = {text, $sformatf(" cluster%0d(busy %0d)", r + 1, rc_busy[r])};
      fail("tb", $sformatf(
           "not quiet after %0d cycles:%s home %0d fabric %0d",
           limit,
           text,
           home_busy_lines,
           fabric_pending()
           ));
    end
  endtask

  task automatic wait_core(int core);
    int waited;
    waited = 0;
    while (!l1_idle(
        core
    ) && waited < 4 * req_bound) begin
      @(posedge clk);
      waited++;
    end
    if (!l1_idle(core)) fail("tb", $sformatf("l1_%0d did not finish its commands", core));
  endtask

  task automatic wait_cores();
    for (int c = 0; c < NUM_CORES; c++) wait_core(c);
  endtask

  function automatic void core_do(int core, cmd_kind_e kind, line_addr_t addr);
    cmd_t cmd;
    cmd.kind = kind;
    cmd.addr = addr;
    l1_cmd[core].push_back(cmd);
  endfunction

  function automatic void remote_do(int index, cmd_kind_e kind, line_addr_t addr);
    cmd_t cmd;
    cmd.kind = kind;
    cmd.addr = addr;
    rc_cmd[index].push_back(cmd);
  endfunction

  task automatic core_run(int core, cmd_kind_e kind, line_addr_t addr);
    core_do(core, kind, addr);
    wait_core(core);
  endtask

  task automatic remote_run(int index, cmd_kind_e kind, line_addr_t addr);
    int waited;
    remote_do(index, kind, addr);
    waited = 0;
    while (!remote_idle(
        index
    ) && waited < 4 * req_bound) begin
      @(posedge clk);
      waited++;
    end
    if (!remote_idle(index)) fail("tb", $sformatf("cluster%0d did not finish", index + 1));
  endtask

  function automatic void expect_that(bit condition, string what);
    if (!condition) fail(test_name, what);
  endfunction

  function automatic core_rsp_op_e last_op(int core);
    if (l1_rsp_log[core].size() == 0) return RSP_WBACK;
    return l1_rsp_log[core][$].op;
  endfunction

  function automatic int received(msg_type_e msg_type);
    int count;
    count = 0;
    foreach (dut_received[i])
    if (dut_received[i].fault == 0 && dut_received[i].hdr.msg_type == msg_type) count++;
    return count;
  endfunction

  // addresses
  function automatic line_addr_t line_at(int bank, int set, int tag);
    return make_addr(bank_t'(bank), set_t'(set), tag_t'(tag));
  endfunction

  function automatic void build_pool(int count, int conflict);
    pool.delete();
    for (int i = 0; i < conflict; i++) pool.push_back(line_at(1, 5, 'h40 + i));
    while (pool.size() < count) begin
      line_addr_t addr;
      bit fresh;
      addr  = line_at(rnd(NUM_BANKS), rnd(NUM_SETS), 'h800 + rnd(64));
      fresh = 1;
      foreach (pool[i]) if (pool[i] == addr) fresh = 0;
      if (fresh) pool.push_back(addr);
    end
  endfunction

  function automatic void quiet_channels();
    rsp_stall_pct = 0;
    snp_stall_pct = 0;
    out_stall_pct = 0;
    in_gap_pct = 0;
    srsp_gap_pct = 0;
  endfunction

  // a final read of every pool line by a remote cluster checks what the cluster gives back
  task automatic read_back_pool();
    foreach (pool[i]) remote_do(0, CMD_LOAD, pool[i]);
    wait_quiet();
  endtask

  task automatic run_random(int store_pct);
    l1_store_pct = store_pct;
    rc_store_pct = store_pct;
    for (int c = 0; c < NUM_CORES; c++) l1_ops_left[c] = ops;
    for (int r = 0; r < NUM_REMOTE; r++) rc_ops_left[r] = remote_ops;
    l1_mode = MODE_RANDOM;
    rc_mode = MODE_RANDOM;
    begin
      int waited;
      waited = 0;
      while (waited < int'(cycle_budget)) begin
        bit done;
        done = 1;
        for (int c = 0; c < NUM_CORES; c++) if (l1_ops_left[c] != 0) done = 0;
        for (int r = 0; r < NUM_REMOTE; r++) if (rc_ops_left[r] != 0) done = 0;
        if (done) break;
        cycles(16);
        waited += 16;
      end
    end
    l1_mode = MODE_DIRECTED;
    rc_mode = MODE_DIRECTED;
    wait_quiet();
  endtask

  // tests
  task automatic test_hit_latency();
    int worst;
    quiet_channels();
    power_on();
    worst = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      line_addr_t addr;
      int gets_before;
      addr = line_at(c % NUM_BANKS, 16 + c, 'h200 + c);

      // own the line in the L2 with no L1 copy: store, then write back
      core_run(c, CMD_STORE, addr);
      core_run(c, CMD_EVICT, addr);
      wait_quiet();
      gets_before = count_sent(MSG_GETS, addr, 0) + count_sent(MSG_GETX, addr, 0);

      // one hit from this core and one from its neighbour
      for (int k = 0; k < 2; k++) begin
        int core;
        core = (c + k) % NUM_CORES;
        cycles(10);
        core_run(core, CMD_LOAD, addr);
        expect_that(l1_rsp_log[core].size() > 0, "no response to the hit");
        if (l1_rsp_log[core].size() > 0) begin
          int first_beat;
          first_beat = l1_rsp_log[core][$].first_beat;
          $display("hit l1_%0d %s: %s, first beat after %0d cycles", core, hex_addr(addr),
                   l1_rsp_log[core][$].op.name(), first_beat);
          if (first_beat > worst) worst = first_beat;
        end
        core_run(core, CMD_EVICT, addr);
        if (k == 0) begin
          // the next reader must find no L1 copy to snoop
          core_run(core, CMD_STORE, addr);
          core_run(core, CMD_EVICT, addr);
          wait_quiet();
        end
      end
      expect_that(count_sent(MSG_GETS, addr, 0) + count_sent(MSG_GETX, addr, 0) == gets_before,
                  $sformatf("a hit on %s went to the home", hex_addr(addr)));
    end
    $display("METRIC hit_latency=%0d", worst);
    expect_that(worst <= 8, $sformatf("first beat of a hit after %0d cycles, limit 8", worst));
  endtask

  task automatic test_read_miss();
    line_addr_t addr;
    power_on();

    // E grant: nobody holds the line
    addr = line_at(0, 3, 'h100);
    core_run(0, CMD_LOAD, addr);
    expect_that(last_op(0) == RSP_DATAE, $sformatf(
                "RdS of an unshared line got %s", last_op(0).name()));
    expect_that(count_sent(MSG_GETS, addr, 0) == 1, "expected one GetS");

    // hit after fill, from another core
    core_run(1, CMD_LOAD, addr);
    expect_that(count_sent(MSG_GETS, addr, 0) == 1, "a hit after the fill went to the home");

    // S grant through a forward: cluster 1 holds the line exclusive
    addr = line_at(1, 3, 'h101);
    remote_run(0, CMD_LOAD, addr);
    core_run(2, CMD_LOAD, addr);
    expect_that(last_op(2) == RSP_DATAS, $sformatf(
                "RdS of a line held by cluster 1 got %s", last_op(2).name()));

    // S grant from memory: both remote clusters share the line
    addr = line_at(2, 3, 'h102);
    remote_run(0, CMD_LOAD, addr);
    remote_run(1, CMD_LOAD, addr);
    core_run(3, CMD_LOAD, addr);
    expect_that(last_op(3) == RSP_DATAS, $sformatf("RdS of a shared line got %s", last_op(3).name()
                ));
    wait_quiet();

    // merged readers: six cores read while one GetS is out
    fabric_lat = 60;
    addr = line_at(3, 3, 'h103);
    for (int c = 2; c < NUM_CORES; c++) core_do(c, CMD_LOAD, addr);
    wait_cores();
    expect_that(count_sent(MSG_GETS, addr, 0) == 1, $sformatf(
                "merged readers sent %0d GetS", count_sent(MSG_GETS, addr, 0)));
    for (int c = 2; c < NUM_CORES; c++)
      expect_that(last_op(c) == RSP_DATAS, $sformatf(
                  "merged reader l1_%0d got %s", c, last_op(c).name()));
    fabric_lat = 8;
    wait_quiet();

    // clean victims: seventeen clean lines in one set, no PutM
    begin
      int gets;
      for (int i = 0; i < NUM_WAYS + 1; i++) begin
        addr = line_at(2, 7, 'h300 + i);
        core_run(i % NUM_CORES, CMD_LOAD, addr);
        core_run(i % NUM_CORES, CMD_EVICT, addr);
      end
      wait_quiet();
      expect_that(count_sent(MSG_PUTM, '0, 1) == 0, "a clean victim was written back");
      gets = 0;
      for (int i = 0; i < NUM_WAYS + 1; i++) begin
        addr = line_at(2, 7, 'h300 + i);
        gets -= count_sent(MSG_GETS, addr, 0);
        core_run(0, CMD_LOAD, addr);
        gets += count_sent(MSG_GETS, addr, 0);
      end
      expect_that(gets >= 1, "seventeen lines fit in one set of sixteen ways");
    end

    // dirty victims: seventeen lines stored in one set, at least one PutM
    for (int i = 0; i < NUM_WAYS + 1; i++)
      core_run(i % NUM_CORES, CMD_STORE, line_at(3, 9, 'h400 + i));
    wait_quiet();
    expect_that(count_sent(MSG_PUTM, '0, 1) >= 1, "no PutM for a dirty victim");
    for (int i = 0; i < NUM_WAYS + 1; i++) remote_do(1, CMD_LOAD, line_at(3, 9, 'h400 + i));
    wait_quiet();
  endtask

  task automatic test_random(int store_pct);
    build_pool(pool_size, pool_conflict);
    power_on();
    run_random(store_pct);
    read_back_pool();
  endtask

  // lines that differ only in PA[15:14] are four lines in the reduced build
  task automatic test_reduced_smoke();
    line_addr_t base;
    line_addr_t lines[4];
    power_on();
    base = line_at(1, 6, 'h55 << 2);
    for (int k = 0; k < 4; k++) begin
      lines[k] = base;
      lines[k][9:8] = 2'(k);
    end
    for (int k = 0; k < 4; k++) core_run(k, CMD_STORE, lines[k]);
    for (int k = 0; k < 4; k++) core_run(k + 4, CMD_LOAD, lines[k]);
    for (int k = 0; k < 4; k++) core_run(k, CMD_STORE, lines[k]);
    for (int k = 0; k < 4; k++) core_run(k, CMD_EVICT, lines[k]);
    wait_quiet();
    for (int k = 0; k < 4; k++) core_run((k + 2) % NUM_CORES, CMD_LOAD, lines[k]);
    for (int k = 0; k < 4; k++) remote_do(0, CMD_LOAD, lines[k]);
    wait_quiet();
    expect_that(count_sent(MSG_GETX, '0, 1) == 4, "each of the four lines needs its own GetX");
  endtask

  // FwdGetX and FwdGetS for lines the cluster dropped clean
  task automatic test_fwd_dropped();
    int nacksd;
    power_on();
    for (int i = 0; i < NUM_WAYS + 4; i++) begin
      core_run(i % NUM_CORES, CMD_LOAD, line_at(0, 11, 'h500 + i));
      core_run(i % NUM_CORES, CMD_EVICT, line_at(0, 11, 'h500 + i));
    end
    wait_quiet();
    for (int i = 0; i < NUM_WAYS + 4; i++)
      remote_do(i % 2, i % 4 < 2 ? CMD_STORE : CMD_LOAD, line_at(0, 11, 'h500 + i));
    wait_quiet();
    nacksd = count_sent(MSG_NACKSD, '0, 1);
    $display("NackSD sent: %0d", nacksd);
    expect_that(nacksd >= 4, $sformatf("%0d NackSD for at least four dropped lines", nacksd));
    for (int i = 0; i < NUM_WAYS + 4; i++)
      core_do(i % NUM_CORES, CMD_LOAD, line_at(0, 11, 'h500 + i));
    wait_quiet();
  endtask

  // forwards that find the line in the write-back buffer
  task automatic test_fwd_wb_race();
    power_on();
    for (int i = 0; i < NUM_WAYS; i++) begin
      core_run(i % NUM_CORES, CMD_STORE, line_at(2, 12, 'h600 + i));
      core_run(i % NUM_CORES, CMD_EVICT, line_at(2, 12, 'h600 + i));
    end
    wait_quiet();

    // hold PutM in the fabric so forwards reach the cluster first
    dat_to_home_extra = 300;
    for (int i = NUM_WAYS; i < NUM_WAYS + 8; i++) begin
      core_do(i % NUM_CORES, CMD_STORE, line_at(2, 12, 'h600 + i));
    end
    wait_cores();
    cycles(20);
    for (int i = 0; i < NUM_WAYS + 8; i++)
      remote_do(i % 2, i % 3 == 0 ? CMD_LOAD : CMD_STORE, line_at(2, 12, 'h600 + i));
    wait_quiet();
    dat_to_home_extra = 0;
    expect_that(count_sent(MSG_PUTM, '0, 1) >= 8, "expected eight dirty victims");
    for (int i = 0; i < NUM_WAYS + 8; i++)
      core_do(i % NUM_CORES, CMD_LOAD, line_at(2, 12, 'h600 + i));
    wait_quiet();
  endtask

  // upgrades that race with back-invalidation of their line
  task automatic test_victim_upg();
    int raced;
    power_on();
    fabric_lat = 30;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < NUM_WAYS; i++) begin
        line_addr_t addr;
        addr = line_at(3, 13, 'h700 + round * 64 + i);
        remote_do(0, CMD_LOAD, addr);
      end
      wait_quiet();
      for (int i = 0; i < NUM_WAYS; i++)
      core_do(i % NUM_CORES, CMD_LOAD, line_at(3, 13, 'h700 + round * 64 + i));
      wait_quiet();

      // every core upgrades its lines while new lines push out the set
      for (int i = 0; i < NUM_WAYS; i++)
      core_do(i % NUM_CORES, CMD_STORE, line_at(3, 13, 'h700 + round * 64 + i));
      for (int i = 0; i < 4; i++)
      core_do((i * 3 + 1) % NUM_CORES, CMD_LOAD, line_at(3, 13, 'h700 + round * 64 + 32 + i));
      wait_quiet();
    end

    // the victim's SnpInv waits at the L1s while its holder sends an Upg
    for (int round = 0; round < 4 && inv_on_upg.size() == 0; round++) begin
      longint unsigned start;
      line_addr_t trigger;
      for (int i = 0; i < NUM_WAYS; i++) remote_do(0, CMD_LOAD, line_at(3, 14, 'h900 + round * 64 + i));
      wait_quiet();
      for (int i = 0; i < NUM_WAYS; i++)
      core_do(i % NUM_CORES, CMD_LOAD, line_at(3, 14, 'h900 + round * 64 + i));
      wait_quiet();
      for (int c = 0; c < NUM_CORES; c++) snp_hold[c] = 1;
      trigger = line_at(3, 14, 'h900 + round * 64 + 32);
      start = cycle;
      core_do(round % NUM_CORES, CMD_LOAD, trigger);
      cycles(12 + 4 * round);
      for (int i = 0; i < NUM_WAYS; i++)
      core_do(i % NUM_CORES, CMD_STORE, line_at(3, 14, 'h900 + round * 64 + i));
      cycles(40);
      for (int c = 0; c < NUM_CORES; c++) snp_hold[c] = 0;
      wait_quiet();
      foreach (inv_on_upg[e]) begin
        int core;
        core = inv_on_upg[e].core;
        $display("l1_%0d: SnpInv for %s taken %0d cycles after the load of %s, its Upg taken %0d cycles before",
                 core, hex_addr(inv_on_upg[e].addr), inv_on_upg[e].taken - start, hex_addr(trigger),
                 inv_on_upg[e].taken - inv_on_upg[e].upg_sent);
        for (int i = l1_rsp_log[core].size() - 1; i >= 0; i--)
        if (l1_rsp_log[core][i].addr == inv_on_upg[e].addr) begin
          expect_that(l1_rsp_log[core][i].op == RSP_DATAM, $sformatf(
                      "l1_%0d: Upg that lost its copy answered with %s", core,
                      l1_rsp_log[core][i].op.name()));
          break;
        end
      end
    end
    expect_that(inv_on_upg.size() > 0, "no SnpInv of a victim met an open Upg of its holder");
    for (int i = 0; i < NUM_WAYS; i++) remote_do(1, CMD_LOAD, line_at(3, 14, 'h900 + i));
    wait_quiet();
    fabric_lat = 8;
    raced = 0;
    for (int c = 0; c < NUM_CORES; c++)
      for (int i = 0; i < l1_rsp_log[c].size(); i++) if (l1_rsp_log[c][i].op == RSP_DATAM) raced++;
    $display("DataM responses (stores, including upgrades that lost their copy): %0d", raced);
  endtask

  // eight cores want one line that another cluster keeps busy at the home
  task automatic test_nack8();
    line_addr_t addr;
    int nacks;
    power_on();
    addr = line_at(1, 14, 'h800);
    remote_unblock_delay = 600;
    remote_do(1, CMD_STORE, addr);
    cycles(3 * fabric_lat + 40);
    for (int c = 0; c < NUM_CORES; c++) core_do(c, CMD_STORE, addr);
    for (int k = 0; k < 4; k++) remote_do(0, CMD_STORE, addr);
    cycles(200);
    remote_unblock_delay = 0;
    wait_quiet();
    nacks = received(MSG_NACK);
    $display("Nacks to the cluster: %0d, max request latency %0d", nacks, max_req_latency);
    expect_that(nacks >= 1, "the cluster was never NACKed");
    for (int c = 0; c < NUM_CORES; c++)
      expect_that(last_op(c) == RSP_DATAM, $sformatf("l1_%0d got %s", c, last_op(c).name()));
    remote_do(0, CMD_LOAD, addr);
    wait_quiet();
  endtask

  // answers for requests that were never made
  task automatic test_grant_none();
    line_addr_t addr;
    int unblocks;
    tb_msg_t msg;
    req_tag_t tag;
    power_on();
    addr = line_at(0, 15, 'h900);
    core_run(0, CMD_LOAD, line_at(1, 15, 'h901));
    wait_quiet();
    unblocks = count_sent(MSG_UNBLOCK, '0, 1);
    tag = '0;
    tag.cluster = cluster_t'(DUT_NODE);
    tag.epoch = dut_epoch;
    tag.entry = 5;
    tag.gen = 3;
    msg = make_msg(MSG_DATA, HOME_NODE, DUT_NODE, addr, tag);
    msg.hdr.grant = GRANT_M;
    msg.data = make_line(addr, 64'hDEAD_0001);

    // one at a time: the log takes one record a cycle
    fabric_inject(msg);
    cycles(20);
    tag.entry = 9;
    fabric_inject(make_msg(MSG_GRANTX, HOME_NODE, DUT_NODE, addr, tag));
    cycles(20);
    tag.entry = 12;
    fabric_inject(make_msg(MSG_NACK, HOME_NODE, DUT_NODE, addr, tag));
    cycles(20);
    tag.entry = 3;
    fabric_inject(make_msg(MSG_WBACK, HOME_NODE, DUT_NODE, addr, tag));
    cycles(20);
    msg.hdr.src = node_t'(2);
    msg.hdr.tag.entry = 40;
    fabric_inject(msg);
    cycles(200);
    expect_that(count_sent(MSG_UNBLOCK, '0, 1) == unblocks, "an unsolicited grant was unblocked");
    begin
      int counts[NUM_ERR_CLASSES];
      log_record_t records[$];
      int overflow;
      int expected_types[$];
      read_counters(counts);
      expect_that(counts[ERRC_PROTOCOL] == 5 && counts[ERRC_STALE] == 0 && counts[ERRC_FORMAT] == 0,
                  $sformatf("class counters%s, expected 5 protocol", counts_text(counts)));
      pop_log(records, overflow);
      expect_that(records.size() == 5 && overflow == 0, $sformatf(
                  "%0d log records and %0d overflow, expected 5 and 0", records.size(), overflow));
      expected_types = '{MSG_DATA, MSG_GRANTX, MSG_NACK, MSG_WBACK, MSG_DATA};
      foreach (records[i]) begin
        expect_that(records[i].syndrome == SYN_NO_ENTRY && records[i].addr == addr, $sformatf(
                    "log record %0d: %s for %s, expected SYN_NO_ENTRY for %s",
                    i,
                    records[i].syndrome.name(),
                    hex_addr(
                        records[i].addr
                    ),
                    hex_addr(
                        addr
                    )
                    ));
        foreach (expected_types[k])
        if (expected_types[k] == records[i].msg_type) begin
          expected_types.delete(k);
          break;
        end
      end
      expect_that(expected_types.size() == 0, "the log does not name every unsolicited message");
    end
    for (int c = 0; c < NUM_CORES; c++) core_do(c, c % 2 ? CMD_STORE : CMD_LOAD, addr);
    wait_quiet();
    remote_do(0, CMD_LOAD, addr);
    wait_quiet();
  endtask

  function automatic void show_split(string name, split_e which);
    $display("METRIC %s_mean=%0.2f", name, split_mean(which));
    $display("METRIC %s_max=%0d", name, split_max[which]);
  endfunction

  typedef struct {
    longint unsigned cycle;
    longint unsigned responses;
    longint unsigned wbacks;
    longint split_sum[NUM_SPLITS];
    int split_count[NUM_SPLITS];
  } stream_mark_t;

  function automatic stream_mark_t mark_stream();
    mark_stream.cycle = cycle;
    mark_stream.responses = responses_delivered;
    mark_stream.wbacks = wback_delivered;
    mark_stream.split_sum = split_sum;
    mark_stream.split_count = split_count;
  endfunction

  // Streams until every core has done its ops. The marks are taken when a tenth of the
  // responses are in and when all but a tenth are, so the ramp at either end does not count.
  task automatic run_stream(longint unsigned total, output stream_mark_t start,
                            output stream_mark_t stop);
    longint unsigned base;
    bit started;
    bit stopped;
    base = responses_delivered;
    start = mark_stream();
    stop = start;
    started = 0;
    stopped = 0;
    l1_mode = MODE_STREAM;
    while (1) begin
      bit done;
      done = 1;
      for (int c = 0; c < NUM_CORES; c++) if (l1_ops_left[c] != 0 || l1_busy[c] != 0) done = 0;
      if (done) break;
      @(posedge clk);
      if (!started && responses_delivered - base >= total / 10) begin
        started = 1;
        start   = mark_stream();
      end
      if (!stopped && responses_delivered - base >= total - total / 10) begin
        stopped = 1;
        stop    = mark_stream();
      end
    end
    l1_mode = MODE_DIRECTED;
  endtask

  // each core streams reads of lines no one holds
  task automatic stream_remote(int per_core, output stream_mark_t start, output stream_mark_t stop);
    longint unsigned total;
    for (int c = 0; c < NUM_CORES; c++) stream_next[c] = {8'(c + 1), 32'h0};
    for (int c = 0; c < NUM_CORES; c++) l1_ops_left[c] = per_core;
    total = longint'(per_core) * NUM_CORES;
    timing_on = 1;
    run_stream(total, start, stop);
    wait_quiet();
    timing_on = 0;
    expect_that(responses_delivered == total, $sformatf(
                "%0d lines delivered, %0d requested", responses_delivered, total));
  endtask

  // every read of a remote stream must have its round trip and its block cycles
  function automatic void show_remote_splits(string name, int reads);
    $display("round trip %0d cycles at the ports, measured mean %0.1f over %0d reads, %0d held behind an earlier DAT",
             round_trip, split_mean(SPLIT_TRIP), split_count[SPLIT_TRIP], trips_held);
    show_split({name, "_req_to_gets"}, SPLIT_REQ);
    show_split({name, "_dat_to_beat"}, SPLIT_DAT);
    show_split({name, "_grantack_to_req"}, SPLIT_ACK);
    expect_that(split_count[SPLIT_TRIP] == reads, $sformatf(
                "%0d round trips measured", split_count[SPLIT_TRIP]));
    expect_that(split_count[SPLIT_REQ] == reads && split_count[SPLIT_DAT] == reads,
                "a request or a fill was not matched to its fabric message");
  endfunction

  task automatic test_remote_bw(bit reorder);
    stream_mark_t start;
    stream_mark_t stop;
    longint unsigned total;
    real rate;
    quiet_channels();
    if (round_trip == 0) round_trip = 120;
    fabric_jitter = reorder ? 32 : 0;
    fabric_in_order = !reorder;
    pool.delete();
    power_on();
    stream_remote(500, start, stop);
    total = 500 * NUM_CORES;
    rate = real'(total - 2 * (total / 10)) / real'(stop.cycle - start.cycle);
    show_remote_splits("remote", 500 * NUM_CORES);
    if (reorder) begin
      $display("METRIC remote_lines_per_cycle_reorder=%0.3f", rate);
      return;
    end
    expect_that(trips_off == 0, $sformatf("%0d round trips differ from %0d", trips_off, round_trip));
    $display("METRIC remote_lines_per_cycle=%0.3f", rate);
    expect_that(rate >= 0.5, $sformatf("remote reads %0.3f lines per cycle, target 0.5", rate));
  endtask

  // one read at a time from an idle cluster
  task automatic test_remote_latency();
    longint sum;
    int worst;
    int count;
    quiet_channels();
    if (round_trip == 0) round_trip = 80;
    fabric_jitter = 0;
    fabric_in_order = 1;
    power_on();
    timing_on = 1;
    sum = 0;
    worst = 0;
    count = 8;
    for (int i = 0; i < count; i++) begin
      int first_beat;
      core_run(i % NUM_CORES, CMD_LOAD, line_at(i % NUM_BANKS, 40 + i, 'hE40 + i));
      wait_quiet();
      first_beat = l1_rsp_log[i%NUM_CORES][$].first_beat;
      sum += first_beat;
      if (first_beat > worst) worst = first_beat;
    end
    timing_on = 0;
    expect_that(split_count[SPLIT_TRIP] == count && trips_off == 0 && trips_held == 0, $sformatf(
                "%0d round trips measured, %0d differ from %0d, %0d held",
                split_count[SPLIT_TRIP],
                trips_off,
                round_trip,
                trips_held
                ));
    $display("first beat of a remote read at a %0d-cycle round trip: mean %0.1f, worst %0d cycles",
             round_trip, real'(sum) / real'(count), worst);
    $display("METRIC remote_first_beat_rt%0d=%0.1f", round_trip, real'(sum) / real'(count));
    show_split("remote_req_to_gets_idle", SPLIT_REQ);
    show_split("remote_dat_to_beat_idle", SPLIT_DAT);
  endtask

  // bad Data offered one a cycle, then every class counter and the log
  task automatic check_dat_burst(tb_msg_t burst[$], err_class_e class_index, syndrome_e syndrome);
    int mark;
    int counts[NUM_ERR_CLASSES];
    log_record_t records[$];
    int overflow;
    bit sent_to[line_addr_t];
    int count;
    count = burst.size();
    reg_write(REG_CNT_CLEAR, 32'h1FF);
    pop_log(records, overflow);
    mark = dut_received.size();
    foreach (burst[i]) begin
      sent_to[burst[i].hdr.addr] = 1;
      fabric_inject(burst[i]);
    end
    for (int waited = 0; waited < 200 && dut_received.size() < mark + count; waited++)
      @(posedge clk);
    expect_that(dut_received.size() == mark + count, $sformatf(
                "%0d of %0d bad Data taken", dut_received.size() - mark, count));
    if (dut_received.size() == mark + count)
      $display("%0d bad Data for %s taken in %0d cycles", count, syndrome.name(),
               dut_received_cycle[mark+count-1] - dut_received_cycle[mark] + 1);
    cycles(100);
    read_counters(counts);
    $display("class counters:%s", counts_text(counts));
    for (int c = 0; c < NUM_ERR_CLASSES; c++)
      expect_that(counts[c] == (c == class_index ? count : 0), $sformatf(
                  "%s burst: class %0d counted %0d, expected %0d", syndrome.name(), c, counts[c],
                  c == class_index ? count : 0));
    pop_log(records, overflow);
    $display("log: %0d records, overflow %0d", records.size(), overflow);
    expect_that(records.size() == 16 && overflow == count - 16, $sformatf(
                "%s burst: %0d log records and overflow %0d for %0d reports, expected 16 and %0d",
                syndrome.name(),
                records.size(),
                overflow,
                count,
                count - 16
                ));
    foreach (records[i])
    expect_that(records[i].syndrome == syndrome && records[i].msg_type == MSG_DATA &&
                    sent_to.exists(records[i].addr), $sformatf(
                "log record %0d: %s type %0d for %s", i, records[i].syndrome.name(),
                records[i].msg_type, hex_addr(records[i].addr)));
  endtask

  // Data for idle RAC entries, then Data with a wrong generation or grant for waiting ones
  task automatic test_dat_burst();
    tb_msg_t burst[$];
    tb_msg_t requests[$];
    int unblocks;
    int mark;
    quiet_channels();
    power_on();
    core_run(0, CMD_LOAD, line_at(1, 30, 'hF80));
    wait_quiet();
    unblocks = count_sent(MSG_UNBLOCK, '0, 1);
    for (int i = 0; i < 24; i++) begin
      req_tag_t tag;
      tb_msg_t msg;
      line_addr_t addr;
      addr = line_at(i % NUM_BANKS, 31, 'hF00 + i);
      tag = '0;
      tag.cluster = cluster_t'(DUT_NODE);
      tag.epoch = dut_epoch;
      tag.entry = RAC_W'(16 + i);
      tag.gen = GEN_W'(i);
      msg = make_msg(MSG_DATA, HOME_NODE, DUT_NODE, addr, tag);
      msg.hdr.grant = GRANT_E;
      msg.data = make_line(addr, 64'hBAD0 + i);
      burst.push_back(msg);
    end
    check_dat_burst(burst, ERRC_PROTOCOL, SYN_NO_ENTRY);
    expect_that(count_sent(MSG_UNBLOCK, '0, 1) == unblocks, "a bad Data was unblocked");

    // the home's Data is held while the entries wait
    hold_message(MSG_DATA, HOME_NODE, '0, 1, 1200, NUM_CORES);
    mark = dut_sent.size();
    for (int c = 0; c < NUM_CORES; c++) core_do(c, CMD_LOAD, line_at(c % NUM_BANKS, 33, 'hF40 + c));
    for (int waited = 0; waited < 400 && count_sent(MSG_GETS, '0, 1) < NUM_CORES + 1; waited++)
      @(posedge clk);
    for (int i = mark; i < dut_sent.size(); i++)
      if (dut_sent[i].hdr.msg_type == MSG_GETS) requests.push_back(dut_sent[i]);
    expect_that(requests.size() == NUM_CORES, $sformatf("%0d GetS waiting", requests.size()));
    burst.delete();
    for (int k = 1; k <= 3; k++)
      foreach (requests[i]) begin
        tb_msg_t msg;
        msg = make_msg(MSG_DATA, HOME_NODE, DUT_NODE, requests[i].hdr.addr, requests[i].hdr.tag);
        msg.hdr.tag.gen += GEN_W'(k);
        msg.hdr.grant = GRANT_E;
        msg.data = make_line(requests[i].hdr.addr, 64'hBAD0 + k);
        burst.push_back(msg);
      end
    check_dat_burst(burst, ERRC_STALE, SYN_STALE_TAG);

    // the right tag with a grant a GetS never takes
    foreach (burst[i]) begin
      burst[i].hdr.tag = requests[i%NUM_CORES].hdr.tag;
      burst[i].hdr.grant = GRANT_M;
    end
    check_dat_burst(burst, ERRC_PROTOCOL, SYN_UNEXPECTED);
    expect_that(count_sent(MSG_UNBLOCK, '0, 1) == unblocks, "a bad Data was unblocked");
    wait_cores();
    wait_quiet();
    expect_that(messages_held == NUM_CORES, $sformatf("%0d Data held", messages_held));
    reg_write(REG_CNT_CLEAR, 32'h1FF);
  endtask

  task automatic test_faults();
    if (fault_pct == 0) fault_pct = 2;
    rc_issue_pct = 25;
    build_pool(pool_size, pool_conflict);
    power_on();
    run_random(30);
    read_back_pool();
    $display(
        "faults injected: %0d corrupt, %0d duplicate, %0d replay; %0d delivered of %0d messages",
        faults_crc, faults_dup, faults_replay, faults_delivered, msgs_to_dut);
    $display("METRIC max_request_latency=%0d", max_req_latency);
    expect_that(max_req_latency <= 4000, "a request took over 4,000 cycles");
    begin
      int counts[NUM_ERR_CLASSES];
      int logged;
      real share;
      log_record_t records[$];
      int overflow;
      read_counters(counts);
      logged = 0;
      for (int c = ERRC_INTEGRITY; c <= ERRC_PROTOCOL; c++) logged += counts[c];
      share = faults_delivered == 0 ? 0.0 : 100.0 * real'(logged) / real'(faults_delivered);
      $display("class counters:%s", counts_text(counts));
      $display("METRIC faults_logged_pct=%0.1f", share);
      expect_that(faults_delivered > 0, "no fault reached the cluster");
      expect_that(share >= 99.0, $sformatf("%0d of %0d faults logged", logged, faults_delivered));
      expect_that(
          logged <= faults_delivered, $sformatf(
          "%0d reports for %0d faults: legitimate messages were dropped", logged, faults_delivered
          ));
      expect_that(counts[ERRC_CORE] == 0, "core-side errors logged");
      pop_log(records, overflow);
      foreach (records[i])
      expect_that(syndrome_class(records[i].syndrome) <= ERRC_PROTOCOL, $sformatf(
                  "log record %0d has syndrome %s", i, records[i].syndrome.name()));
    end
  endtask

  // cache reset alone in mid-traffic, with the L1s reset too
  task automatic test_reset_cache();
    epoch_t old_epoch;
    build_pool(pool_size, pool_conflict);
    power_on();
    reg_write(REG_BACKOFF_BASE, 32'h20);
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < NUM_CORES; c++) l1_ops_left[c] = ops;
      for (int r = 0; r < NUM_REMOTE; r++) rc_ops_left[r] = remote_ops;
      l1_mode = MODE_RANDOM;
      rc_mode = MODE_RANDOM;
      cycles(300 + rnd(300));
      old_epoch = dut_epoch;
      rst_n <= 1'b0;
      dut_was_reset = 1;
      cluster_acked = 0;
      cycles(1);
      shadow_lose_all();
      cycles(10);
      l1_mode = MODE_DIRECTED;
      for (int c = 0; c < NUM_CORES; c++) l1_cmd[c].delete();
      core_do(0, CMD_LOAD, pool[0]);
      l1_early = 1;
      rst_n <= 1'b1;
      wait_open();
      l1_early = 0;
      expect_that(dut_epoch == epoch_t'(old_epoch + 1), $sformatf(
                  "epoch %0d after %0d", dut_epoch, old_epoch));
      cycles(1);
      l1_mode = MODE_RANDOM;
      cycles(500);
      l1_mode = MODE_DIRECTED;
      rc_mode = MODE_DIRECTED;
      wait_quiet();
    end
    read_back_pool();
  endtask

  // register reset alone in mid-traffic, with a read held over it
  task automatic test_reset_apb();
    int waited;
    bit ready;
    bit error;
    logic [APB_DATA_W-1:0] data;
    build_pool(pool_size, pool_conflict);
    power_on();
    reg_expect(REG_ID, ID_VALUE, "ID");
    reg_write(REG_BACKOFF_BASE, 32'h30);
    reg_write(REG_ESC_THRESHOLD, 32'h6);
    reg_write(REG_IRQ_ENABLE, 32'hFF);
    reg_write(REG_CTRL, 32'h0);
    reg_expect(REG_BACKOFF_BASE, 32'h30, "BACKOFF_BASE");
    for (int c = 0; c < NUM_CORES; c++) l1_ops_left[c] = ops;
    for (int r = 0; r < NUM_REMOTE; r++) rc_ops_left[r] = remote_ops;
    l1_mode = MODE_RANDOM;
    rc_mode = MODE_RANDOM;
    cycles(300);

    apb_rst_n <= 1'b0;
    cycles(2);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b0;
    apb_paddr <= REG_ID;
    cycles(1);
    apb_penable <= 1'b1;
    cycles(12);
    apb_rst_n <= 1'b1;
    apb_complete(8, waited, ready, data, error);
    expect_that(ready && waited <= 2, $sformatf(
                "a read held over the register reset completed %0d cycles after it", waited));
    expect_that(data == ID_VALUE, $sformatf("ID read over the reset gave %h", data));

    reg_expect(REG_BACKOFF_BASE, 32'h10, "BACKOFF_BASE after the register reset");
    reg_expect(REG_ESC_THRESHOLD, 32'h4, "ESC_THRESHOLD after the register reset");
    reg_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after the register reset");
    reg_expect(REG_CTRL, 32'h1, "CTRL after the register reset");
    reg_expect(REG_LOG_STATUS, 32'h0, "LOG_STATUS after the register reset");
    reg_read(REG_STATUS, data);
    expect_that(data[1:0] == 2'b11, $sformatf("STATUS %h: traffic stopped by a register reset", data
                ));
    l1_mode = MODE_DIRECTED;
    rc_mode = MODE_DIRECTED;
    wait_quiet();
    run_random(30);
  endtask

  typedef enum int {
    DOMAIN_CACHE,
    DOMAIN_APB,
    DOMAIN_POR
  } domain_e;

  // a Nack that fails only the epoch check
  function automatic tb_msg_t stale_nack(line_addr_t addr, epoch_t epoch);
    req_tag_t tag;
    tag = '0;
    tag.cluster = cluster_t'(DUT_NODE);
    tag.epoch = epoch;
    tag.entry = RAC_W'(50);
    return make_msg(MSG_NACK, HOME_NODE, DUT_NODE, addr, tag);
  endfunction

  task automatic drive_domain(domain_e domain, logic value);
    case (domain)
      DOMAIN_CACHE: rst_n <= value;
      DOMAIN_APB: apb_rst_n <= value;
      default: por_n <= value;
    endcase
  endtask

  // A core request, a fabric message and an APB access are offered in the first cycle after
  // one reset domain alone. The offers are queued at the falling edge before the release, so
  // the models drive them from the release edge.
  task automatic offer_after_reset(domain_e domain);
    line_addr_t addr;
    longint unsigned first_cycle;
    longint unsigned nack_cycle;
    int mark;
    int waited;
    bit ready;
    bit error;
    logic [APB_DATA_W-1:0] data;
    epoch_t old_epoch;
    int counts[NUM_ERR_CLASSES];
    log_record_t records[$];
    int overflow;
    string name;
    name = domain.name();
    addr = line_at(int'(domain), 50, 'hF40 + int'(domain));
    wait_quiet();
    reg_write(REG_CNT_CLEAR, 32'h1FF);
    pop_log(records, overflow);
    old_epoch = dut_epoch;
    mark = dut_received.size();

    @(posedge clk);
    drive_domain(domain, 1'b0);
    if (domain == DOMAIN_CACHE) begin
      dut_was_reset = 1;
      cluster_acked = 0;
    end
    cycles(1);
    if (domain == DOMAIN_CACHE) shadow_lose_all();
    cycles(6);
    @(negedge clk);
    timing_on = 1;
    core_do(0, CMD_LOAD, addr);
    fabric_inject(stale_nack(addr, old_epoch + 2));
    if (domain == DOMAIN_CACHE) l1_eager = 1;
    @(posedge clk);
    drive_domain(domain, 1'b1);
    apb_release = 0;
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b0;
    apb_paddr <= REG_ID;
    @(posedge clk);
    first_cycle = cycle;
    apb_penable <= 1'b1;
    apb_complete(1, waited, ready, data, error);
    expect_that(ready && !error && data == ID_VALUE, $sformatf(
                "%s: APB read in the first cycle after the reset: PREADY %b PSLVERR %b ID %h",
                name,
                ready,
                error,
                data
                ));

    if (domain == DOMAIN_CACHE) begin
      wait_open();
      l1_eager = 0;
    end
    wait_core(0);
    wait_quiet();
    timing_on = 0;
    expect_that(dut_received.size() > mark && dut_received[mark].hdr.msg_type == MSG_NACK,
                $sformatf("%s: the stale Nack was not the first message taken", name));
    nack_cycle = dut_received.size() > mark ? dut_received_cycle[mark] : 0;
    $display("%s: request taken %0d cycles and fabric message %0d cycles after the reset ended",
             name, core_req_taken[addr] - first_cycle, nack_cycle - first_cycle);
    if (domain == DOMAIN_CACHE) begin
      expect_that(dut_epoch == epoch_t'(old_epoch + 1), $sformatf(
                  "%s: epoch %0d after %0d", name, dut_epoch, old_epoch));
      expect_that(nack_cycle >= first_cycle + SWEEP_CYCLES && nack_cycle <= first_cycle +
                      SWEEP_CYCLES + 1, $sformatf(
                  "%s: fabric message taken %0d cycles after the reset, the sweep is %0d",
                  name,
                  nack_cycle - first_cycle,
                  SWEEP_CYCLES
                  ));
      expect_that(core_req_taken[addr] > cluster_ack_cycle &&
                      core_req_taken[addr] <= cluster_ack_cycle + 4, $sformatf(
                  "%s: request taken at cycle %0d, ClusterResetAck at %0d",
                  name,
                  core_req_taken[addr],
                  cluster_ack_cycle
                  ));
    end else begin
      expect_that(dut_epoch == old_epoch, $sformatf(
                  "%s: ClusterReset with epoch %0d", name, dut_epoch));
      expect_that(nack_cycle == first_cycle, $sformatf(
                  "%s: fabric message taken %0d cycles after the reset", name,
                  nack_cycle - first_cycle));
      expect_that(core_req_taken[addr] == first_cycle, $sformatf(
                  "%s: core request taken %0d cycles after the reset",
                  name,
                  core_req_taken[addr] - first_cycle
                  ));
    end
    reg_read(REG_STATUS, data);
    expect_that(data[1:0] == 2'b11 && epoch_t'(data[5:4]) == dut_epoch, $sformatf(
                "%s: STATUS %h, epoch %0d", name, data, dut_epoch));
    read_counters(counts);
    for (int c = 0; c < NUM_ERR_CLASSES; c++)
      expect_that(counts[c] == (c == ERRC_STALE ? 1 : 0), $sformatf(
                  "%s: class counters%s, expected the stale Nack only", name, counts_text(counts)));
    pop_log(records, overflow);
    expect_that(records.size() == 1 && overflow == 0 && records[0].syndrome == SYN_STALE_EPOCH &&
                    records[0].addr == addr, $sformatf(
                "%s: %0d log records, overflow %0d", name, records.size(), overflow));
  endtask

  // every reset domain alone, power-on first while the epoch is still 0
  task automatic test_reset_ports();
    int resets;
    logic [APB_DATA_W-1:0] data;
    ops = 150;
    remote_ops = 60;
    build_pool(pool_size, pool_conflict);
    power_on();
    resets = count_sent(MSG_CLRESET, '0, 1);
    for (int c = 0; c < NUM_CORES; c++) l1_ops_left[c] = ops;
    for (int r = 0; r < NUM_REMOTE; r++) rc_ops_left[r] = remote_ops;
    l1_mode = MODE_RANDOM;
    rc_mode = MODE_RANDOM;
    cycles(200 + rnd(200));
    por_n <= 1'b0;
    cycles(2 + rnd(10));
    por_n <= 1'b1;
    cycles(200);
    l1_mode = MODE_DIRECTED;
    rc_mode = MODE_DIRECTED;
    wait_quiet();
    expect_that(count_sent(MSG_CLRESET, '0, 1) == resets, "power-on reset alone sent a ClusterReset");
    expect_that(responses_delivered > 0, "no traffic");
    reg_read(REG_STATUS, data);
    expect_that(data[1:0] == 2'b11 && data[5:4] == 2'd0, $sformatf(
                "STATUS %h after the power-on reset alone", data));
    expect_only_classes('0);
    read_back_pool();

    quiet_channels();
    offer_after_reset(DOMAIN_POR);
    offer_after_reset(DOMAIN_APB);
    offer_after_reset(DOMAIN_CACHE);
    read_back_pool();
  endtask

  // testbench hooks for directed tests
  function automatic void hold_message(msg_type_e msg_type, int src, line_addr_t addr, bit any_addr,
                                       int extra, int count);
    hold_rule_t rule;
    rule.msg_type = msg_type;
    rule.src = src;
    rule.any_addr = any_addr;
    rule.addr = addr;
    rule.extra = extra;
    rule.count = count;
    hold_rules.push_back(rule);
  endfunction

  function automatic int sent_index(msg_type_e msg_type, line_addr_t addr, int from);
    for (int i = from; i < dut_sent.size(); i++)
    if (dut_sent[i].hdr.msg_type == msg_type && dut_sent[i].hdr.addr == addr) return i;
    return -1;
  endfunction

  function automatic int received_for(msg_type_e msg_type, line_addr_t addr);
    int count;
    count = 0;
    foreach (dut_received[i])
    if (dut_received[i].fault == 0 && dut_received[i].hdr.msg_type == msg_type &&
          dut_received[i].hdr.addr == addr)
      count++;
    return count;
  endfunction

  task automatic wait_for_sent(msg_type_e msg_type, line_addr_t addr, int count, int limit);
    int waited;
    waited = 0;
    while (count_sent(
        msg_type, addr, 0
    ) < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (count_sent(msg_type, addr, 0) < count)
      fail(test_name, $sformatf(
           "no %s for %s within %0d cycles", msg_type.name(), hex_addr(addr), limit));
  endtask

  // the watched lines are refreshed at the falling edge
  task automatic expect_home_memory(line_addr_t addr, bit poison);
    int w;
    w = watch(addr);
    repeat (2) @(negedge clk);
    expect_that(watch_poison[w] == poison, $sformatf(
                "home poison of %s is %0d, expected %0d", hex_addr(addr), watch_poison[w], poison));
    if (!poison && !lost.exists(addr))
      expect_that(watch_value_ok[w] && watch_value[w] == latest_value(addr), $sformatf(
                  "home memory of %s holds %0d, latest store %0d",
                  hex_addr(
                      addr
                  ),
                  watch_value[w],
                  latest_value(
                      addr
                  )
                  ));
  endtask

  task automatic expect_only_classes(logic [NUM_ERR_CLASSES-1:0] allowed);
    int counts[NUM_ERR_CLASSES];
    read_counters(counts);
    for (int c = 0; c < NUM_ERR_CLASSES; c++)
      expect_that(allowed[c] || counts[c] == 0, $sformatf(
                  "class %0d counted %0d, counters%s", c, counts[c], counts_text(counts)));
  endtask

  // ECC errors planted through ECC_INJECT, and poison carried to the home and back
  task automatic expect_ecc_log(syndrome_e syndrome, line_addr_t planted[$], int count);
    log_record_t records[$];
    int overflow;
    int seen[line_addr_t];
    pop_log(records, overflow);
    expect_that(overflow == 0, $sformatf("log overflow %0d", overflow));
    expect_that(records.size() == count, $sformatf(
                "%0d log records for %0d %s reports", records.size(), count, syndrome.name()));
    foreach (records[i]) begin
      bit known;
      show_record(records[i]);
      known = 0;
      foreach (planted[k]) if (planted[k] == records[i].addr) known = 1;
      expect_that(records[i].syndrome == syndrome && known, $sformatf(
                  "log record %0d: %s for %s, expected %s for a planted line",
                  i,
                  records[i].syndrome.name(),
                  hex_addr(
                      records[i].addr
                  ),
                  syndrome.name()
                  ));
      if (known) seen[records[i].addr] = 1;
    end
    foreach (planted[k])
      expect_that(seen.exists(planted[k]), $sformatf("no log record for %s", hex_addr(planted[k])));
  endtask

  task automatic test_ecc();
    line_addr_t poisoned_lines[$];
    int counts[NUM_ERR_CLASSES];
    int uncorrected;
    int poisoned;
    logic [APB_DATA_W-1:0] data;
    poison_ok = 1;
    quiet_channels();
    power_on();
    reg_write(REG_IRQ_ENABLE, 32'h80);
    expect_that(!irq, "irq asserted after power-on");

    // single errors, planted by the fill of one line per bank
    for (int flip = 1; flip <= 2; flip++) begin
      line_addr_t planted[$];
      for (int b = 0; b < NUM_BANKS; b++) planted.push_back(line_at(b, 40 + flip, 'hC00 + b));
      reg_write(REG_ECC_INJECT, 32'h100 | flip);
      reg_expect(REG_ECC_INJECT, flip, "ECC_INJECT after arming");
      foreach (planted[b]) core_run(b, CMD_LOAD, planted[b]);
      wait_quiet();

      // read them back from the array through another core
      foreach (planted[b]) core_run(b + 4, CMD_LOAD, planted[b]);
      wait_quiet();
      read_counters(counts);
      $display("flip %0d: counters%s", flip, counts_text(counts));
      expect_that(counts[ERRC_ECC_CORR] >= NUM_BANKS && counts[ERRC_ECC_CORR] <= 16, $sformatf(
                  "%0d corrected errors for %0d planted lines", counts[ERRC_ECC_CORR], NUM_BANKS));
      expect_that(counts[ERRC_ECC_UNCORR] == 0, "a single error was reported uncorrectable");
      expect_that(l1_poisoned_beats == 0, "a corrected line reached a core poisoned");
      expect_ecc_log(SYN_ECC_CORRECTED, planted, counts[ERRC_ECC_CORR]);
      reg_expect(REG_IRQ_STATUS, 32'h40, "IRQ_STATUS after corrected errors");
      expect_that(!irq, "irq asserted for a class that is not enabled");
      reg_write(REG_IRQ_STATUS, 32'h0);
      reg_expect(REG_IRQ_STATUS, 32'h40, "IRQ_STATUS after writing 0");
      reg_write(REG_IRQ_STATUS, 32'h40);
      reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after writing 1");
      reg_write(REG_CNT_CLEAR, 32'h40);
      reg_expect(REG_CNT + APB_ADDR_W'(4 * ERRC_ECC_CORR), 32'h0, "CNT6 after CNT_CLEAR");
    end

    // double errors: dirty lines in the L2 with no L1 copy, whose write-backs are the next writes
    for (int b = 0; b < NUM_BANKS; b++) begin
      poisoned_lines.push_back(line_at(b, 45, 'hC10 + b));
      core_run(b, CMD_STORE, poisoned_lines[b]);
      core_run(b, CMD_EVICT, poisoned_lines[b]);
    end
    wait_quiet();
    reg_write(REG_ECC_INJECT, 32'h103);
    foreach (poisoned_lines[b]) core_run(b, CMD_STORE, poisoned_lines[b]);
    foreach (poisoned_lines[b]) core_run(b, CMD_EVICT, poisoned_lines[b]);
    wait_quiet();
    expect_that(!irq, "irq asserted before a double error was read");

    // a core reads the first line: beat 0 poisoned, beat 1 intact
    core_run(5, CMD_LOAD, poisoned_lines[0]);
    wait_quiet();
    expect_that(l1_last_poison[5][0], $sformatf(
                "poison %b on the beats of a line with a double error in word 0", l1_last_poison[5]
                ));
    read_counters(counts);
    uncorrected = counts[ERRC_ECC_UNCORR];
    expect_that(uncorrected >= 1, "no uncorrectable error counted");
    begin
      line_addr_t first[$];
      first.push_back(poisoned_lines[0]);
      expect_ecc_log(SYN_ECC_UNCORRECTED, first, uncorrected);
    end
    reg_expect(REG_IRQ_STATUS, 32'h80, "IRQ_STATUS after an uncorrectable error");
    expect_that(irq, "irq low with an enabled class pending");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    cycles(2);
    expect_that(!irq, "irq high with its class disabled");
    reg_write(REG_IRQ_ENABLE, 32'h80);
    cycles(2);
    expect_that(irq, "irq low after the class was enabled again");
    reg_write(REG_IRQ_STATUS, 32'h40);
    cycles(2);
    expect_that(irq, "irq cleared by writing another class");
    reg_write(REG_IRQ_STATUS, 32'h80);
    cycles(2);
    expect_that(!irq, "irq high after IRQ_STATUS was cleared");

    // the second line leaves as a victim: PutM carries the poison, and the home keeps it
    for (int i = 0; i < 2 * NUM_WAYS; i++)
      core_do(i % NUM_CORES, CMD_LOAD, line_at(1, 45, 'hD00 + i));
    wait_quiet();
    begin
      int index;
      index = sent_index(MSG_PUTM, poisoned_lines[1], 0);
      expect_that(index >= 0, "the poisoned victim was not written back");
      if (index >= 0) expect_that(dut_sent[index].poison, "PutM of a poisoned line without poison");
    end
    expect_home_memory(poisoned_lines[1], 1);
    poisoned = remote_poisoned_lines;
    remote_run(0, CMD_LOAD, poisoned_lines[1]);
    expect_that(remote_poisoned_lines == poisoned + 1,
                "cluster 1 read the written-back line clean");
    core_run(6, CMD_LOAD, poisoned_lines[1]);
    expect_that(l1_last_poison[6] == '1, $sformatf(
                "poison %b on the beats of a line the home holds poisoned", l1_last_poison[6]));

    // a full-line store by cluster 1 clears it at the home
    remote_run(0, CMD_STORE, poisoned_lines[1]);
    remote_run(0, CMD_EVICT, poisoned_lines[1]);
    wait_quiet();
    expect_home_memory(poisoned_lines[1], 0);
    core_run(7, CMD_LOAD, poisoned_lines[1]);
    expect_that(l1_last_poison[7] == '0, "poison after a full-line write of good data");

    // the third line is forwarded: Data and ShWb carry the poison
    poisoned = remote_poisoned_lines;
    remote_run(1, CMD_LOAD, poisoned_lines[2]);
    wait_quiet();
    expect_that(remote_poisoned_lines == poisoned + 1, "forwarded data reached cluster 2 clean");
    begin
      int index;
      index = sent_index(MSG_SHWB, poisoned_lines[2], 0);
      expect_that(index >= 0, "no ShWb for the dirty forwarded line");
      if (index >= 0) expect_that(dut_sent[index].poison, "ShWb of a poisoned line without poison");
    end
    expect_home_memory(poisoned_lines[2], 1);
    remote_run(0, CMD_LOAD, poisoned_lines[2]);
    expect_that(remote_poisoned_lines == poisoned + 2, "a later reader got the line clean");

    // the fourth line goes to a writer by FwdGetX, whose store clears the poison
    poisoned = remote_poisoned_lines;
    remote_run(0, CMD_STORE, poisoned_lines[3]);
    expect_that(remote_poisoned_lines == poisoned + 1, "FwdGetX data reached cluster 1 clean");
    core_run(1, CMD_LOAD, poisoned_lines[3]);
    expect_that(l1_last_poison[1] == '0, "poison after cluster 1 wrote the whole line");

    // a core store over the first line clears the poison in the array
    core_run(0, CMD_STORE, poisoned_lines[0]);
    core_run(0, CMD_EVICT, poisoned_lines[0]);
    wait_quiet();
    read_counters(counts);
    uncorrected = counts[ERRC_ECC_UNCORR];
    core_run(2, CMD_LOAD, poisoned_lines[0]);
    wait_quiet();
    expect_that(l1_last_poison[2] == '0, "poison after a core wrote the whole line");
    read_counters(counts);
    expect_that(counts[ERRC_ECC_UNCORR] == uncorrected,
                "an uncorrectable error after the line was rewritten");

    read_counters(counts);
    for (int c = ERRC_INTEGRITY; c <= ERRC_CORE; c++)
      expect_that(counts[c] == 0, $sformatf("class %0d counted%s", c, counts_text(counts)));
    $display(
        "poisoned beats at the cores %0d, poisoned lines from the cluster %0d, at clusters %0d",
        l1_poisoned_beats, dut_poisoned_lines, remote_poisoned_lines);
    reg_read(REG_STATUS, data);
    expect_that(data[1:0] == 2'b11, $sformatf("STATUS %h", data));
  endtask

  // a PutM from the new owner overtakes its Unblock, and a PutM from the old owner crosses a forward
  task automatic test_review_a();
    line_addr_t addr;
    line_addr_t crossing;
    int waited;
    power_on();
    addr = line_at(1, 20, 'hB00);
    void'(watch(addr));
    hold_message(MSG_UNBLOCK, DUT_NODE, addr, 0, 3000, 1);
    core_run(0, CMD_STORE, addr);
    core_run(0, CMD_EVICT, addr);
    for (int i = 0; i < 2 * NUM_WAYS; i++)
      core_do(i % NUM_CORES, CMD_LOAD, line_at(1, 20, 'hB01 + i));
    wait_for_sent(MSG_PUTM, addr, 1, 2500);
    waited = 0;
    while (home_putm_from_requester == 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    expect_that(messages_held == 1 && count_sent(MSG_UNBLOCK, addr, 0) == 1,
                "the Unblock was not sent and held");
    expect_that(home_putm_from_requester == 1,
                "the PutM did not reach the home before its Unblock");
    wait_quiet();
    expect_that(home_stale_putm == 0, $sformatf("%0d PutM taken as stale", home_stale_putm));
    expect_home_memory(addr, 0);
    expect_that(watch_owner[watch(addr)] == -1, "the line kept an owner after its PutM");
    remote_run(1, CMD_LOAD, addr);
    expect_that(received_for(MSG_FWDGETS, addr) == 0, "the home forwarded a line it holds");
    core_run(3, CMD_LOAD, addr);

    // the old owner's PutM is held while cluster 1 takes the line
    crossing = line_at(2, 20, 'hB40);
    core_run(2, CMD_STORE, crossing);
    core_run(2, CMD_EVICT, crossing);
    wait_quiet();
    hold_message(MSG_PUTM, DUT_NODE, crossing, 0, 400, 1);
    for (int i = 0; i < 2 * NUM_WAYS; i++)
      core_do(i % NUM_CORES, CMD_LOAD, line_at(2, 20, 'hB41 + i));
    wait_for_sent(MSG_PUTM, crossing, 1, 2500);
    remote_do(0, CMD_STORE, crossing);
    wait_quiet();
    expect_that(count_sent(MSG_NACKSD, crossing, 0) == 0,
                "NackSD for a line in the write-back buffer");
    expect_that(received_for(MSG_FWDGETX, crossing) == 1, "no FwdGetX crossed the PutM");
    remote_run(1, CMD_LOAD, crossing);
    core_run(4, CMD_LOAD, crossing);
    wait_quiet();
  endtask

  // replayed PutMs and an escalated GetX replayed to the home
  task automatic test_review_b();
    line_addr_t lines[$];
    tb_msg_t replays[$];
    line_addr_t addr;
    int dropped;
    power_on();
    for (int i = 0; i < 20; i++) lines.push_back(line_at(3, 22, 'hB80 + i));
    foreach (lines[i]) begin
      core_do(i % NUM_CORES, CMD_STORE, lines[i]);
      core_do(i % NUM_CORES, CMD_EVICT, lines[i]);
    end
    wait_quiet();
    for (int i = 0; i < 2 * NUM_WAYS; i++)
      core_do(i % NUM_CORES, CMD_LOAD, line_at(3, 22, 'hBC0 + i));
    wait_quiet();
    foreach (dut_sent[i])
      foreach (lines[k])
        if (dut_sent[i].hdr.msg_type == MSG_PUTM && dut_sent[i].hdr.addr == lines[k])
          replays.push_back(dut_sent[i]);
    expect_that(replays.size() == lines.size(), $sformatf(
                "%0d PutM for %0d dirty victims", replays.size(), lines.size()));

    // newer data from cluster 1, then the cluster fetches the lines again and drops them clean
    foreach (lines[i]) begin
      remote_do(0, CMD_STORE, lines[i]);
      remote_do(0, CMD_EVICT, lines[i]);
    end
    wait_quiet();
    foreach (lines[i]) core_do(i % NUM_CORES, CMD_LOAD, lines[i]);
    wait_quiet();
    for (int i = 0; i < 2 * NUM_WAYS; i++)
      core_do(i % NUM_CORES, CMD_LOAD, line_at(3, 22, 'hC00 + i));
    wait_quiet();
    dropped = home_faults_dropped;
    foreach (replays[i]) home_inject(replays[i], 3, i);
    cycles(100);
    expect_that(
        home_faults_dropped - dropped == replays.size() && home_faults_taken == 0, $sformatf(
        "home dropped %0d of %0d replayed PutM", home_faults_dropped - dropped, replays.size()));
    foreach (lines[i]) expect_home_memory(lines[i], 0);
    foreach (lines[i]) remote_do(1, CMD_LOAD, lines[i]);
    wait_quiet();

    // an escalated GetX, replayed while the line is busy again
    reg_write(REG_ESC_THRESHOLD, 32'h1);
    addr = line_at(0, 23, 'hC80);
    remote_unblock_delay = 800;
    remote_do(1, CMD_STORE, addr);
    cycles(100);
    remote_unblock_delay = 0;
    core_do(0, CMD_STORE, addr);
    wait_quiet();
    // every attempt is replayed, the first included
    replays.delete();
    foreach (dut_sent[i])
      if (dut_sent[i].hdr.msg_type == MSG_GETX && dut_sent[i].hdr.addr == addr)
        replays.push_back(dut_sent[i]);
    $display("GetX attempts for %s: %0d", hex_addr(addr), replays.size());
    expect_that(replays.size() == 1 << ATTEMPT_W, $sformatf(
                "%0d GetX attempts, expected the last one to wait at the home", replays.size()));
    foreach (replays[i])
      expect_that(replays[i].hdr.tag.attempt == ATTEMPT_W'(i), $sformatf(
                  "GetX %0d has attempt %0d", i, replays[i].hdr.tag.attempt));
    expect_that(replays[$].hdr.tag.escalated, "the GetX never escalated");
    remote_unblock_delay = 800;
    remote_do(1, CMD_LOAD, addr);
    cycles(100);
    remote_unblock_delay = 0;
    dropped = home_faults_dropped;
    foreach (replays[i]) home_inject(replays[i], 3, 0);
    cycles(20);
    remote_do(0, CMD_STORE, addr);
    wait_quiet();
    expect_that(
        home_faults_dropped - dropped == replays.size() && home_faults_taken == 0, $sformatf(
        "home dropped %0d of %0d replayed GetX", home_faults_dropped - dropped, replays.size()));
    core_run(2, CMD_LOAD, addr);
    wait_quiet();
    reg_write(REG_ESC_THRESHOLD, 32'h4);
    replay_wrapped_generations();
  endtask

  // One core reuses each of its IDs at once, so its RAC entries wrap their generations
  // faster than the fabric lifetime. Every GetS is copied to the home at the latest cycle
  // the fabric allows.
  task automatic replay_wrapped_generations();
    int mark;
    int copies;
    int dropped;
    int waits;
    int saved_lat;
    int saved_jitter;
    saved_lat = fabric_lat;
    saved_jitter = fabric_jitter;
    fabric_lat = 4;
    fabric_jitter = 0;
    quiet_channels();
    mark = dut_sent.size();
    copies = 0;
    dropped = home_faults_dropped;
    waits = home_wrap_wait_cycles;
    stream_next[0] = {8'hB0, 32'h0};
    l1_ops_left[0] = 24 * 8;
    l1_mode = MODE_STREAM;
    while (l1_ops_left[0] != 0 || l1_busy[0] != 0 || mark < dut_sent.size()) begin
      for (; mark < dut_sent.size(); mark++)
      if (dut_sent[mark].hdr.msg_type == MSG_GETS) begin
        home_inject(dut_sent[mark], 3, int'(dut_sent_cycle[mark] + FABRIC_LIFETIME - cycle));
        copies++;
      end
      @(posedge clk);
    end
    l1_mode = MODE_DIRECTED;
    fabric_lat = saved_lat;
    fabric_jitter = saved_jitter;
    cycles(FABRIC_LIFETIME + 8);
    wait_quiet();
    $display("%0d GetS copied at the fabric lifetime, generation wraps waited %0d cycles", copies,
             home_wrap_wait_cycles - waits);
    expect_that(copies >= 24 * 8, $sformatf("%0d GetS copied", copies));
    expect_that(home_wrap_wait_cycles > waits, "no generation wrapped within the fabric lifetime");
    expect_that(home_faults_dropped - dropped == copies && home_faults_taken == 0, $sformatf(
                "home dropped %0d of %0d GetS copies", home_faults_dropped - dropped, copies));
  endtask

  // a ClusterReset held in the fabric, a duplicate of it, and a resend after a cache reset
  task automatic test_review_c();
    line_addr_t lines[$];
    logic [APB_DATA_W-1:0] data;
    int first;
    int resets;
    hold_message(MSG_CLRESET, DUT_NODE, '0, 1, 1500, 1);
    for (int c = 0; c < NUM_CORES; c++) begin
      lines.push_back(line_at(c % NUM_BANKS, 24, 'hD00 + c));
      core_do(c, CMD_STORE, lines[c]);
    end
    l1_eager = 1;
    fork
      power_on();
      begin
        cycles(SWEEP_CYCLES + 400);
        reg_read(REG_STATUS, data);
        expect_that(data[1:0] == 2'b01 && !req_open, $sformatf(
                    "STATUS %h while the ClusterReset is held", data));
      end
    join
    l1_eager = 0;
    expect_that(messages_held == 1, "the ClusterReset was not held");
    expect_that(cycle - cluster_ack_cycle <= 4, $sformatf(
                "REQ ports opened %0d cycles after the ClusterResetAck", cycle - cluster_ack_cycle
                ));
    wait_cores();
    wait_quiet();

    // a duplicate reaches the home while the cluster owns lines and forwards are under way
    first = sent_index(MSG_CLRESET, '0, 0);
    foreach (lines[i]) remote_do(i % NUM_REMOTE, CMD_LOAD, lines[i]);
    home_inject(dut_sent[first], 2, 5);
    for (int c = 0; c < NUM_CORES; c++) core_do(c, CMD_STORE, lines[(c+1)%NUM_CORES]);
    wait_quiet();
    expect_that(home_duplicate_resets == 1 && cluster_acks == 2, $sformatf(
                "%0d duplicate resets at the home, %0d acks to the cluster",
                home_duplicate_resets,
                cluster_acks
                ));
    reg_read(REG_STATUS, data);
    expect_that(data[1:0] == 2'b11 && data[5:4] == 2'd0, $sformatf(
                "STATUS %h after a duplicate ClusterResetAck", data));
    foreach (lines[i]) remote_do(i % NUM_REMOTE, CMD_LOAD, lines[i]);
    wait_quiet();
    expect_only_classes('0);

    // cache reset with the ClusterReset held past the resend time
    resets = count_sent(MSG_CLRESET, '0, 1);
    hold_message(MSG_CLRESET, DUT_NODE, '0, 1, 6000, 1);
    rst_n <= 1'b0;
    dut_was_reset = 1;
    cluster_acked = 0;
    cycles(1);
    shadow_lose_all();
    cycles(10);
    rst_n <= 1'b1;
    wait_open();
    expect_that(count_sent(MSG_CLRESET, '0, 1) == resets + 2, $sformatf(
                "%0d ClusterReset sent, expected the held one and its resend",
                count_sent(
                    MSG_CLRESET, '0, 1
                ) - resets
                ));
    begin
      int sent[$];
      foreach (dut_sent[i]) if (dut_sent[i].hdr.msg_type == MSG_CLRESET) sent.push_back(i);
      if (sent.size() >= resets + 2) begin
        longint unsigned gap;
        gap = dut_sent_cycle[sent[resets+1]] - dut_sent_cycle[sent[resets]];
        expect_that(gap >= 4096 && gap <= 4200, $sformatf(
                    "ClusterReset resent after %0d cycles", gap));
      end
    end
    foreach (lines[i]) core_do(i, CMD_STORE, lines[i]);
    wait_quiet(12000);
    for (int i = 0; i < 100 && cluster_acks < 4; i++) @(posedge clk);
    expect_that(cluster_acks == 4, $sformatf(
                "%0d ClusterResetAck delivered, expected 4", cluster_acks));
    reg_read(REG_STATUS, data);
    expect_that(data[1:0] == 2'b11 && data[5:4] == 2'd1, $sformatf(
                "STATUS %h after the resend", data));
    foreach (lines[i]) remote_do(i % NUM_REMOTE, CMD_LOAD, lines[i]);
    wait_quiet();
  endtask

  // cache reset while the L1s hold lines in M
  task automatic test_review_d();
    line_addr_t lines[$];
    epoch_t old_epoch;
    logic [APB_DATA_W-1:0] data;
    int mark;
    build_pool(32, 0);
    power_on();
    foreach (pool[i]) core_do(i % NUM_CORES, CMD_STORE, pool[i]);
    wait_quiet();
    for (int i = 0; i < 8; i++) core_do(i % NUM_CORES, CMD_EVICT, pool[i]);
    for (int i = 8; i < 12; i++) remote_do(i % NUM_REMOTE, CMD_STORE, pool[i]);
    wait_quiet();
    for (int c = 0; c < NUM_CORES; c++) core_do(c, CMD_LOAD, line_at(c % NUM_BANKS, 60, 'hE00 + c));
    cycles(12);

    old_epoch = dut_epoch;
    rst_n <= 1'b0;
    dut_was_reset = 1;
    cluster_acked = 0;
    cycles(1);
    shadow_lose_all();
    cycles(2);
    for (int c = 0; c < NUM_CORES; c++)
      expect_that(agent_state[c].size() == 0 && l1_busy[c] == 0 && l1_wb[c] == 0, $sformatf(
                  "l1_%0d kept %0d lines over the cache reset", c, agent_state[c].size()));
    mark = dut_sent.size();
    cycles(20);
    rst_n <= 1'b1;
    wait_open();
    expect_that(dut_epoch == epoch_t'(old_epoch + 1), $sformatf(
                "epoch %0d after %0d", dut_epoch, old_epoch));
    expect_that(dut_sent.size() > mark && dut_sent[mark].hdr.msg_type == MSG_CLRESET,
                "the first message after the reset is not ClusterReset");
    reg_read(REG_STATUS, data);
    expect_that(data[1:0] == 2'b11 && data[5:4] == 2'(old_epoch + 1), $sformatf(
                "STATUS %h after the cache reset", data));

    // traffic over the lines the L1s held
    foreach (pool[i]) core_do((i + 3) % NUM_CORES, i % 3 == 0 ? CMD_STORE : CMD_LOAD, pool[i]);
    wait_quiet();
    foreach (pool[i]) remote_do(i % NUM_REMOTE, i % 2 ? CMD_STORE : CMD_LOAD, pool[i]);
    wait_quiet();
    foreach (pool[i]) core_do((i + 5) % NUM_CORES, CMD_STORE, pool[i]);
    wait_quiet();
    ops = 200;
    remote_ops = 80;
    run_random(30);
    read_back_pool();
    expect_only_classes(8'h04);
  endtask

  // register reset alone in mid-traffic, with an access in the first cycle after it
  task automatic test_review_e();
    int waited;
    bit ready;
    bit error;
    logic [APB_DATA_W-1:0] data;
    epoch_t epoch;
    int resets;
    fabric_lat = 40;
    build_pool(pool_size, pool_conflict);
    power_on();
    reg_read(REG_STATUS, data);
    epoch = epoch_t'(data[5:4]);
    expect_that(epoch == dut_epoch, $sformatf(
                "STATUS epoch %0d, ClusterReset epoch %0d", epoch, dut_epoch));
    resets = count_sent(MSG_CLRESET, '0, 1);
    for (int c = 0; c < NUM_CORES; c++) l1_ops_left[c] = ops;
    for (int r = 0; r < NUM_REMOTE; r++) rc_ops_left[r] = remote_ops;
    l1_mode = MODE_RANDOM;
    rc_mode = MODE_RANDOM;
    for (int round = 0; round < 4; round++) begin
      bit write;
      cycles(150 + rnd(300));
      expect_only_classes('0);
      apb_rst_n <= 1'b0;
      cycles(2 + rnd(12));

      // the setup phase is the first cycle with apb_rst_n high
      write = round % 2 == 0;
      apb_rst_n <= 1'b1;
      apb_psel <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite <= write;
      apb_paddr <= write ? REG_BACKOFF_BASE : REG_ID;
      apb_pwdata <= 32'h20 + round;
      @(posedge clk);
      apb_penable <= 1'b1;
      apb_complete(1, waited, ready, data, error);
      expect_that(ready && !error, $sformatf(
                  "access in the first cycle after the register reset: PREADY %b PSLVERR %b",
                  ready,
                  error
                  ));
      if (!write) expect_that(data == ID_VALUE, $sformatf("ID read as %h", data));
      @(posedge clk);
      reg_expect(REG_BACKOFF_BASE, write ? 32'h20 + round : 32'h10, "BACKOFF_BASE");
      reg_read(REG_STATUS, data);
      expect_that(data[1:0] == 2'b11 && epoch_t'(data[5:4]) == epoch, $sformatf(
                  "STATUS %h after the register reset, epoch was %0d", data, epoch));
    end
    l1_mode = MODE_DIRECTED;
    rc_mode = MODE_DIRECTED;
    wait_quiet();
    expect_that(count_sent(MSG_CLRESET, '0, 1) == resets && dut_epoch == epoch,
                "a register reset started a cluster reset");
    expect_that(responses_delivered > 0, "no traffic");
    read_back_pool();
  endtask

  // scenarios kept from the protocol model, dv/tests/cases/model_*.txt
  task automatic test_case_putm_before_forward();
    line_addr_t addr;
    power_on();
    addr = line_at(1, 50, 'hE40);
    core_run(0, CMD_STORE, addr);
    core_run(0, CMD_EVICT, addr);
    wait_quiet();
    hold_message(MSG_PUTM, DUT_NODE, addr, 0, 150, 1);
    hold_message(MSG_FWDGETX, HOME_NODE, addr, 0, 400, 1);
    for (int i = 0; i < 2 * NUM_WAYS; i++)
      core_do(i % NUM_CORES, CMD_LOAD, line_at(1, 50, 'hE41 + i));
    wait_for_sent(MSG_PUTM, addr, 1, 2500);
    remote_do(0, CMD_STORE, addr);
    wait_quiet();
    expect_that(messages_held == 2, $sformatf("%0d of the PutM and FwdGetX held", messages_held));
    expect_that(
        count_sent(MSG_NACKSD, addr, 0) == 1, $sformatf(
        "%0d NackSD for a forward that found the line written back", count_sent(MSG_NACKSD, addr, 0)
        ));
    expect_that(home_stale_putm == 0, "the owner's PutM was taken as stale");
    remote_run(1, CMD_LOAD, addr);
    core_run(2, CMD_LOAD, addr);
  endtask

  task automatic test_case_replayed_forward();
    line_addr_t addr;
    tb_msg_t copy;
    int found;
    int counts[NUM_ERR_CLASSES];
    int answers;
    power_on();
    addr = line_at(2, 51, 'hE80);
    core_run(0, CMD_LOAD, addr);
    remote_run(0, CMD_LOAD, addr);
    found = -1;
    foreach (dut_received[i])
      if (dut_received[i].fault == 0 && dut_received[i].hdr.msg_type == MSG_FWDGETS &&
          dut_received[i].hdr.addr == addr)
        found = i;
    expect_that(found >= 0, "no FwdGetS reached the cluster");
    remote_run(0, CMD_STORE, addr);
    wait_quiet();
    expect_that(received_for(MSG_INV, addr) == 1, "no Inv followed the FwdGetS");
    if (found >= 0) begin
      answers = count_sent(MSG_SHACK, addr, 0) + count_sent(MSG_SHWB, addr, 0) +
          count_sent(MSG_NACKSD, addr, 0) + count_sent(MSG_DATA, addr, 0);
      copy = dut_received[found];
      copy.fault = 3;
      fabric_inject(copy);
      cycles(100);
      expect_that(count_sent(MSG_SHACK, addr, 0) + count_sent(MSG_SHWB, addr, 0) + count_sent(
                  MSG_NACKSD, addr, 0) + count_sent(MSG_DATA, addr, 0) == answers,
                  "the copy of an old FwdGetS was answered");
    end
    read_counters(counts);
    expect_that(counts[ERRC_REPLAY] == 1, $sformatf(
                "counters%s, expected one replay", counts_text(counts)));
    expect_only_classes(8'h08);
    core_run(1, CMD_LOAD, addr);
    remote_run(1, CMD_LOAD, addr);
  endtask

  // the fill's directory write must reach a request that follows it closely
  task automatic test_case_dir_bypass();
    quiet_channels();
    fabric_jitter = 0;
    power_on();
    for (int delay = 0; delay < 16; delay++) begin
      line_addr_t addr;
      int waited;
      addr = line_at(delay % NUM_BANKS, 52, 'hEC0 + delay);
      core_do(1, CMD_LOAD, addr);
      waited = 0;
      while (received_for(
          MSG_DATA, addr
      ) == 0 && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      cycles(delay);
      core_do(0, CMD_LOAD, addr);
      wait_quiet();
      expect_that(last_op(1) == RSP_DATAE, $sformatf(
                  "delay %0d: first reader got %s", delay, last_op(1).name()));
      expect_that(last_op(0) == RSP_DATAS, $sformatf(
                  "delay %0d: second reader got %s", delay, last_op(0).name()));
      core_run(1, CMD_STORE, addr);
      core_run(0, CMD_LOAD, addr);
    end
  endtask

  // a forward meets a silent drop and a read that snoops the dropping core
  task automatic test_case_snoop_result_in_p2();
    quiet_channels();
    fabric_jitter = 0;
    power_on();
    for (int delay = 0; delay < 24; delay++) begin
      line_addr_t addr;
      addr = line_at(delay % NUM_BANKS, 53, 'hF00 + delay);
      core_do(1, CMD_LOAD, addr);
      core_do(1, CMD_EVICT, addr);
      cycles(2 * fabric_lat + 3);
      core_do(0, CMD_LOAD, addr);
      cycles(delay);
      remote_do(delay % NUM_REMOTE, CMD_LOAD, addr);
      wait_quiet();
      core_run(2, CMD_STORE, addr);
      remote_run((delay + 1) % NUM_REMOTE, CMD_LOAD, addr);
    end
  endtask

  // a snoop answer must wait for the same core's earlier write-back
  task automatic test_case_srsp_order();
    quiet_channels();
    fabric_jitter = 0;
    power_on();
    for (int delay = 0; delay < 24; delay++) begin
      line_addr_t addr;
      addr = line_at(delay % NUM_BANKS, 54, 'hF40 + delay);
      core_do(1, CMD_LOAD, addr);
      core_do(1, CMD_STORE, addr);
      core_do(1, CMD_EVICT, addr);
      cycles(2);
      core_do(0, CMD_STORE, addr);
      cycles(delay);
      remote_do(delay % NUM_REMOTE, CMD_LOAD, addr);
      wait_quiet();
      remote_run((delay + 1) % NUM_REMOTE, CMD_LOAD, addr);
      core_run(3, CMD_LOAD, addr);
    end
  endtask

  // core and fabric transfers at the DUT ports, for the write-back tests
  typedef enum int {
    SEEN_SNOOP_SHARED,
    SEEN_SNOOP_INV,
    SEEN_SNPACK,
    SEEN_SNPACKDATA,
    SEEN_WBDATA,
    SEEN_CORE_WBACK,
    SEEN_CORE_DATA,
    SEEN_FORWARD,
    SEEN_WBACK,
    SEEN_CORE_REQ,
    SEEN_GRANTACK
  } seen_kind_e;

  typedef struct {
    seen_kind_e kind;
    longint unsigned cycle;
    int core;
    line_addr_t addr;
    int snoop_tag;
    req_tag_t tag;
    msg_type_e msg_type;
    line_t data;
  } seen_t;

  localparam int HOLD_FOREVER = 1_000_000;

  bit port_watch = 0;
  seen_t port_seen[$];
  beat_t srsp_beat0[NUM_CORES];

  function automatic void see(seen_kind_e kind, int core, logic [PA_W-1:0] pa, int snoop_tag,
                              line_t data);
    seen_t item;
    item.kind = kind;
    item.cycle = cycle;
    item.core = core;
    item.addr = pa[PA_W-1:LINE_OFFSET_W];
    item.snoop_tag = snoop_tag;
    item.tag = '0;
    item.msg_type = MSG_NONE;
    item.data = data;
    port_seen.push_back(item);
  endfunction

  function automatic void see_fabric(seen_kind_e kind, fab_msg_t msg);
    seen_t item;
    item.kind = kind;
    item.cycle = cycle;
    item.core = -1;
    item.addr = msg.hdr.addr;
    item.snoop_tag = 0;
    item.tag = msg.hdr.tag;
    item.msg_type = msg.hdr.msg_type;
    item.data = '0;
    port_seen.push_back(item);
  endfunction

  always @(posedge clk) begin
    if (port_watch && rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (tb.core_snp_valid[c] && tb.core_snp_ready[c])
          see(tb.core_snp_op[c] ? SEEN_SNOOP_INV : SEEN_SNOOP_SHARED, c, tb.core_snp_addr[c],
              int'(tb.core_snp_tag[c]), '0);
        if (tb.core_srsp_valid[c] && tb.core_srsp_ready[c]) begin
          case (core_srsp_op_e'(tb.core_srsp_op[c]))
            SRSP_SNPACK: see(SEEN_SNPACK, c, tb.core_srsp_addr[c], int'(tb.core_srsp_tag[c]), '0);
            SRSP_SNPACKDATA, SRSP_WBDATA: begin
              if (!tb.core_srsp_beat[c]) srsp_beat0[c] = tb.core_srsp_data[c];
              else
                see(tb.core_srsp_op[c] == SRSP_WBDATA ? SEEN_WBDATA : SEEN_SNPACKDATA, c,
                    tb.core_srsp_addr[c], int'(tb.core_srsp_tag[c]),
                    {tb.core_srsp_data[c], srsp_beat0[c]});
            end
            SRSP_GRANTACK:
            see(SEEN_GRANTACK, c, tb.core_srsp_addr[c], int'(tb.core_srsp_id[c]), '0);
            default: ;
          endcase
        end
        if (tb.core_req_valid[c] && tb.core_req_ready[c])
          see(SEEN_CORE_REQ, c, tb.core_req_addr[c], int'(tb.core_req_id[c]), '0);
        if (tb.core_rsp_valid[c] && tb.core_rsp_ready[c] && !tb.core_rsp_beat[c])
          see(tb.core_rsp_op[c] == RSP_WBACK ? SEEN_CORE_WBACK : SEEN_CORE_DATA, c,
              tb.core_rsp_addr[c], int'(tb.core_rsp_poison[c]), '0);
      end
      if (tb.fab_fwd_in_valid && tb.fab_fwd_in_ready) see_fabric(SEEN_FORWARD, tb.fab_fwd_in_msg);
      if (tb.fab_rsp_in_valid && tb.fab_rsp_in_ready) begin
        fab_msg_t msg;
        msg = tb.fab_rsp_in_msg;
        if (msg.hdr.msg_type == MSG_WBACK) see_fabric(SEEN_WBACK, msg);
      end
    end
  end

  // first transfer of a kind for a line at or after a cycle, core -1 for any
  function automatic int seen_index(seen_kind_e kind, int core, line_addr_t addr,
                                    longint unsigned from = 0);
    foreach (port_seen[i])
    if (port_seen[i].kind == kind && (core < 0 || port_seen[i].core == core) &&
          port_seen[i].addr == addr && port_seen[i].cycle >= from)
      return i;
    return -1;
  endfunction

  function automatic int seen_count(seen_kind_e kind);
    int count;
    count = 0;
    foreach (port_seen[i]) if (port_seen[i].kind == kind) count++;
    return count;
  endfunction

  function automatic bit holds_value(line_addr_t addr, line_t line, longint unsigned value);
    longint unsigned found;
    return line_value(addr, line, found) && found == value;
  endfunction

  // messages held by a rule leave the fabric at once; returns how many
  function automatic int release_held(msg_type_e msg_type, int node, line_addr_t addr,
                                      bit any_addr);
    vnet_e vnet;
    int count;
    vnet  = msg_vnet(msg_type);
    count = 0;
    for (int i = 0; i < bag[node][vnet].size(); i++)
    if (bag[node][vnet][i].hdr.msg_type == msg_type && bag[node][vnet][i].due > cycle &&
          (any_addr || bag[node][vnet][i].hdr.addr == addr)) begin
      bag[node][vnet][i].due = cycle;
      count++;
    end
    return count;
  endfunction

  function automatic void stop_holding(msg_type_e msg_type, int src);
    foreach (hold_rules[i])
    if (hold_rules[i].msg_type == msg_type && hold_rules[i].src == src) hold_rules[i].count = 0;
  endfunction

  task automatic wait_remotes(int limit);
    int waited;
    waited = 0;
    while (!(remote_idle(0) && remote_idle(1)) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!(remote_idle(0) && remote_idle(1)))
      fail("tb", $sformatf("remote clusters busy after %0d cycles", limit));
  endtask

  // a dirty inclusion victim whose core answers the back-invalidation with its data
  task automatic test_wb_l1_victim();
    power_on();
    port_watch = 1;
    for (int round = 0; round < NUM_BANKS; round++) begin
      line_addr_t victim;
      longint unsigned value;
      int owner;
      int fillers;
      int snoop;
      int answer;
      int putm;
      owner  = (3 * round + 1) % NUM_CORES;
      victim = line_at(round, 80 + round, 'h400);
      for (int k = 0; k < 3; k++) core_run(owner, CMD_STORE, victim);
      value = latest_value(victim);
      expect_that(get_state(owner, victim) == CL_M, $sformatf(
                  "l1_%0d holds %s in %s after its stores",
                  owner,
                  hex_addr(
                      victim
                  ),
                  get_state(
                      owner, victim
                  ).name()
                  ));

      // the fillers stay in their L1s, so no way of the set is free of L1 copies
      fillers = 0;
      while (count_sent(MSG_PUTM, victim, 0) == 0 && fillers < 3 * NUM_WAYS) begin
        core_run((owner + 1 + fillers % (NUM_CORES - 1)) % NUM_CORES, CMD_LOAD,
                 line_at(round, 80 + round, 'h401 + fillers));
        cycles(20);
        fillers++;
      end
      wait_quiet();

      // the PutM can leave after the last filler's core is done, so its WbAck may still be due
      for (int waited = 0; waited < 4000 && received_for(MSG_WBACK, victim) == 0; waited++) cycles(1);
      $display("round %0d: %s left after %0d fillers", round, hex_addr(victim), fillers);

      expect_that(count_sent(MSG_PUTM, victim, 0) == 1, $sformatf(
                  "%0d PutM for the dirty victim %s", count_sent(MSG_PUTM, victim, 0), hex_addr(
                  victim)));
      expect_that(get_state(owner, victim) == CL_I, $sformatf(
                  "l1_%0d kept %s after its eviction from the L2", owner, hex_addr(victim)));
      snoop  = seen_index(SEEN_SNOOP_INV, owner, victim);
      answer = seen_index(SEEN_SNPACKDATA, owner, victim);
      expect_that(snoop >= 0, $sformatf("no SnpInv to l1_%0d for %s", owner, hex_addr(victim)));
      expect_that(answer >= 0, $sformatf(
                  "no SnpAckData from l1_%0d for %s", owner, hex_addr(victim)));
      if (snoop >= 0 && answer >= 0)
        expect_that(port_seen[answer].snoop_tag == port_seen[snoop].snoop_tag &&
                        holds_value(victim, port_seen[answer].data, value),
                    "SnpAckData with another tag or without the stored value");
      expect_that(seen_index(SEEN_WBDATA, owner, victim) < 0, "the core wrote the victim back");
      putm = sent_index(MSG_PUTM, victim, 0);
      if (putm >= 0) begin
        expect_that(holds_value(victim, dut_sent[putm].data, value) && !dut_sent[putm].poison,
                    $sformatf("PutM of %s does not carry store %0d", hex_addr(victim), value));
        expect_that(dut_sent[putm].hdr.tag.entry < NUM_WBB && dut_sent[putm].hdr.tag.attempt == 0,
                    $sformatf("PutM tag: %s", msg_text(dut_sent[putm])));
        if (answer >= 0)
          expect_that(dut_sent_cycle[putm] > port_seen[answer].cycle,
                      "PutM sent before the SnpAckData arrived");
      end
      expect_that(received_for(MSG_WBACK, victim) == 1, "the PutM was not acknowledged");
      expect_home_memory(victim, 0);

      // later readers, in the cluster and outside it
      core_run((owner + 2) % NUM_CORES, CMD_LOAD, victim);
      expect_that(last_op((owner + 2) % NUM_CORES) == RSP_DATAE, $sformatf(
                  "reader after the write-back got %s", last_op((owner + 2) % NUM_CORES).name()));
      remote_run(round % NUM_REMOTE, CMD_LOAD, victim);
      core_run(owner, CMD_LOAD, victim);
      remote_run((round + 1) % NUM_REMOTE, CMD_STORE, victim);
      core_run((owner + 5) % NUM_CORES, CMD_LOAD, victim);
      wait_quiet();
    end
  endtask

  // sixteen victims fill the write-back buffer while the fabric holds their PutM and WbAck
  task automatic test_wb_full_buffer();
    line_addr_t dirty[$];
    line_addr_t spare[$];
    line_addr_t stalled[2];
    longint unsigned expected[8];
    int stalled_core[2];
    int entries[int];
    int loads;
    int requests;
    int freed;
    int index;
    longint unsigned freed_at;
    power_on();
    port_watch = 1;
    for (int i = 0; i < NUM_WAYS; i++) begin
      dirty.push_back(line_at(2, 70, 'h600 + i));
      spare.push_back(line_at(3, 71, 'h680 + i));
    end
    foreach (dirty[i]) begin
      core_do(i % NUM_CORES, CMD_STORE, dirty[i]);
      core_do(i % NUM_CORES, CMD_EVICT, dirty[i]);
      core_do((i + 4) % NUM_CORES, CMD_STORE, spare[i]);
      core_do((i + 4) % NUM_CORES, CMD_EVICT, spare[i]);
    end
    wait_quiet();
    expect_that(count_sent(MSG_PUTM, '0, 1) == 0, "a victim left before either set was full");

    // clean fills push the dirty lines out one at a time
    hold_message(MSG_PUTM, DUT_NODE, '0, 1, HOLD_FOREVER, -1);
    hold_message(MSG_WBACK, HOME_NODE, '0, 1, HOLD_FOREVER, -1);
    loads = 0;
    while (count_sent(MSG_PUTM, '0, 1) < NUM_WBB && loads < 3 * NUM_WAYS) begin
      core_run(loads % NUM_CORES, CMD_LOAD, line_at(2, 70, 'h640 + loads));
      cycles(20);
      loads++;
    end
    cycles(50);
    $display("buffer full after %0d loads", loads);
    expect_that(count_sent(MSG_PUTM, '0, 1) == NUM_WBB, $sformatf(
                "%0d PutM, expected %0d", count_sent(MSG_PUTM, '0, 1), NUM_WBB));
    foreach (dirty[i]) begin
      index = sent_index(MSG_PUTM, dirty[i], 0);
      expect_that(index >= 0, $sformatf("no PutM for %s", hex_addr(dirty[i])));
      if (index >= 0) entries[int'(dut_sent[index].hdr.tag.entry)] = 1;
    end
    expect_that(entries.size() == NUM_WBB, $sformatf(
                "%0d buffer entries named by %0d PutM", entries.size(), NUM_WBB));
    expect_that(received(MSG_WBACK) == 0, "a WbAck got through the hold");

    // forwards served from the full buffer
    for (int i = 0; i < 8; i++) expected[i] = latest_value(dirty[i]);
    for (int i = 0; i < 4; i++) remote_do(0, CMD_LOAD, dirty[i]);
    for (int i = 4; i < 8; i++) remote_do(1, CMD_STORE, dirty[i]);
    wait_remotes(3000);
    expect_that(received(MSG_WBACK) == 0 && count_sent(MSG_PUTM, '0, 1) == NUM_WBB,
                "the buffer drained while the forwards were served");
    for (int i = 0; i < 8; i++) begin
      bit shared;
      shared = i < 4;
      expect_that(received_for(shared ? MSG_FWDGETS : MSG_FWDGETX, dirty[i]) == 1, $sformatf(
                  "no %s for %s", shared ? "FwdGetS" : "FwdGetX", hex_addr(dirty[i])));
      index = sent_index(MSG_DATA, dirty[i], 0);
      expect_that(index >= 0, $sformatf("no Data for %s from the buffer", hex_addr(dirty[i])));
      if (index >= 0)
        expect_that(dut_sent[index].hdr.dst == node_t'(shared ? 1 : 2) &&
                        dut_sent[index].hdr.grant == (shared ? GRANT_S : GRANT_M) &&
                        holds_value(dirty[i], dut_sent[index].data, expected[i]),
                    $sformatf("Data from the buffer: %s, expected value %0d", msg_text(
                              dut_sent[index]), expected[i]));
      if (shared) begin
        index = sent_index(MSG_SHWB, dirty[i], 0);
        expect_that(index >= 0 && count_sent(MSG_SHACK, dirty[i], 0) == 0, $sformatf(
                    "no ShWb for %s from the buffer", hex_addr(dirty[i])));
        if (index >= 0)
          expect_that(holds_value(dirty[i], dut_sent[index].data, expected[i]),
                      "ShWb without the victim's data");
      end else
        expect_that(count_sent(MSG_FWDACK, dirty[i], 0) == 1, $sformatf(
                    "no FwdAck for %s from the buffer", hex_addr(dirty[i])));
      expect_that(count_sent(MSG_NACKSD, dirty[i], 0) == 0, $sformatf(
                  "NackSD for %s, which is in the buffer", hex_addr(dirty[i])));
    end

    // dirty victims of another bank find no free entry
    stalled[0] = line_at(3, 71, 'h6C0);
    stalled[1] = line_at(3, 71, 'h6C1);
    stalled_core[0] = 5;
    stalled_core[1] = 6;
    core_do(stalled_core[0], CMD_LOAD, stalled[0]);
    core_do(stalled_core[1], CMD_STORE, stalled[1]);
    cycles(400);
    expect_that(count_sent(MSG_PUTM, '0, 1) == NUM_WBB, "a PutM left a full buffer");
    for (int k = 0; k < 2; k++)
      expect_that(get_state(stalled_core[k], stalled[k]) == CL_I, $sformatf(
                  "%s filled while its dirty victim had no buffer entry", hex_addr(stalled[k])));

    // requests for lines in the buffer wait for their own entry's WbAck
    requests = count_sent(MSG_GETS, '0, 1) + count_sent(MSG_GETX, '0, 1);
    core_do(3, CMD_LOAD, dirty[8]);
    core_do(4, CMD_STORE, dirty[9]);
    core_do(7, CMD_LOAD, dirty[10]);
    cycles(300);
    expect_that(count_sent(MSG_GETS, '0, 1) + count_sent(MSG_GETX, '0, 1) == requests,
                "a request for a line in the buffer went to the home");
    expect_that(get_state(3, dirty[8]) == CL_I && get_state(4, dirty[9]) == CL_I &&
                    get_state(7, dirty[10]) == CL_I, "a line in the buffer was granted");
    expect_that(release_held(MSG_PUTM, HOME_NODE, dirty[8], 0) == 1, "the PutM was not held");
    cycles(150);
    expect_that(get_state(3, dirty[8]) == CL_I, "the line was granted before its WbAck");
    expect_that(release_held(MSG_WBACK, DUT_NODE, dirty[8], 0) == 1, "the WbAck was not held");
    wait_core(3);
    index = seen_index(SEEN_WBACK, -1, dirty[8]);
    expect_that(index >= 0, "the WbAck never reached the cluster");
    freed_at = index >= 0 ? port_seen[index].cycle : cycle;
    index = sent_index(MSG_GETS, dirty[8], 0);
    expect_that(index >= 0 && dut_sent_cycle[index] > freed_at,
                "GetS for a line in the buffer before its WbAck");
    index = seen_index(SEEN_CORE_DATA, 3, dirty[8]);
    expect_that(index >= 0 && port_seen[index].cycle > freed_at,
                "data for a line in the buffer before its WbAck");
    expect_that(get_state(4, dirty[9]) == CL_I && get_state(7, dirty[10]) == CL_I,
                "a line was granted while its entry waits for its WbAck");

    // one stalled eviction takes the freed entry
    for (int waited = 0; waited < 1000 && count_sent(MSG_PUTM, '0, 1) == NUM_WBB; waited++)
      @(posedge clk);
    expect_that(count_sent(MSG_PUTM, '0, 1) == NUM_WBB + 1, $sformatf(
                "%0d PutM after one entry was freed", count_sent(MSG_PUTM, '0, 1)));
    index = -1;
    foreach (dut_sent[i]) if (dut_sent[i].hdr.msg_type == MSG_PUTM) index = i;
    if (index >= 0) begin
      freed = 0;
      foreach (spare[i]) if (dut_sent[index].hdr.addr == spare[i]) freed = 1;
      expect_that(freed && dut_sent_cycle[index] > freed_at, $sformatf(
                  "PutM after the first WbAck: %s", msg_text(dut_sent[index])));
    end

    // let every held PutM and WbAck go
    stop_holding(MSG_PUTM, DUT_NODE);
    stop_holding(MSG_WBACK, HOME_NODE);
    freed = release_held(MSG_PUTM, HOME_NODE, '0, 1) + release_held(MSG_WBACK, DUT_NODE, '0, 1);
    $display("released %0d held messages", freed);
    wait_quiet();
    for (int k = 0; k < 2; k++)
      expect_that(get_state(stalled_core[k], stalled[k]) != CL_I, $sformatf(
                  "%s not filled after the WbAcks", hex_addr(stalled[k])));
    expect_that(get_state(4, dirty[9]) == CL_M && get_state(7, dirty[10]) != CL_I,
                "a request for a line in the buffer did not complete");
    begin
      int spare_putm;
      spare_putm = 0;
      foreach (spare[i]) spare_putm += count_sent(MSG_PUTM, spare[i], 0);
      expect_that(spare_putm == 2, $sformatf("%0d PutM from the second set, expected 2", spare_putm));
    end
    expect_that(received(MSG_WBACK) == count_sent(MSG_PUTM, '0, 1), $sformatf(
                "%0d WbAck for %0d PutM", received(MSG_WBACK), count_sent(MSG_PUTM, '0, 1)));
    expect_that(home_stale_putm == 8, $sformatf(
                "%0d stale PutM at the home, expected 8 behind the forwards", home_stale_putm));

    // read everything back
    foreach (dirty[i]) remote_do(i % NUM_REMOTE, CMD_LOAD, dirty[i]);
    foreach (spare[i]) remote_do(i % NUM_REMOTE, CMD_LOAD, spare[i]);
    wait_quiet();
    foreach (dirty[i]) core_do(i % NUM_CORES, CMD_LOAD, dirty[i]);
    foreach (stalled[k]) core_do(k, CMD_LOAD, stalled[k]);
    wait_quiet();
  endtask

  // FwdGetX meets the owner's WbData for the same line
  task automatic test_wb_fwd_l1_wb();
    int raced;
    int recalled;
    power_on();
    port_watch = 1;
    raced = 0;
    recalled = 0;
    for (int delay = 0; delay < 48; delay++) begin
      line_addr_t addr;
      longint unsigned value;
      int core;
      int remote;
      int forward;
      int data;
      int wbdata;
      int wback;
      int snoop;
      longint unsigned start;
      addr = line_at(delay % NUM_BANKS, 90 + delay / NUM_BANKS, 'h700 + delay);
      core = delay % NUM_CORES;
      remote = delay % NUM_REMOTE;
      core_run(core, CMD_STORE, addr);
      core_run(core, CMD_STORE, addr);
      value = latest_value(addr);
      start = cycle;
      remote_do(remote, CMD_STORE, addr);
      cycles(delay);
      core_do(core, CMD_EVICT, addr);
      wait_quiet();

      expect_that(received_for(MSG_FWDGETX, addr) == 1, $sformatf(
                  "delay %0d: %0d FwdGetX", delay, received_for(MSG_FWDGETX, addr)));
      data = sent_index(MSG_DATA, addr, 0);
      expect_that(data >= 0, $sformatf("delay %0d: no Data for the FwdGetX", delay));
      if (data >= 0)
        expect_that(dut_sent[data].hdr.dst == node_t'(remote + 1) &&
                        dut_sent[data].hdr.grant == GRANT_M &&
                        holds_value(addr, dut_sent[data].data, value), $sformatf(
                    "delay %0d: %s, expected grant M and store %0d",
                    delay,
                    msg_text(
                        dut_sent[data]
                    ),
                    value
                    ));
      expect_that(count_sent(MSG_FWDACK, addr, 0) == 1 && count_sent(MSG_NACKSD, addr, 0) == 0,
                  $sformatf("delay %0d: FwdAck %0d NackSD %0d", delay, count_sent(
                            MSG_FWDACK, addr, 0), count_sent(MSG_NACKSD, addr, 0)));
      wbdata = seen_index(SEEN_WBDATA, core, addr, start);
      wback  = seen_index(SEEN_CORE_WBACK, core, addr, start);
      if (wbdata >= 0) begin
        expect_that(holds_value(addr, port_seen[wbdata].data, value), "WbData without the store");
        expect_that(wback >= 0 && port_seen[wback].cycle > port_seen[wbdata].cycle, $sformatf(
                    "delay %0d: no WbAck for the WbData of l1_%0d", delay, core));
      end
      forward = seen_index(SEEN_FORWARD, -1, addr, start);
      if (wbdata >= 0 && wback >= 0 && forward >= 0 && data >= 0 &&
          port_seen[forward].cycle <= port_seen[wback].cycle &&
          port_seen[wbdata].cycle <= dut_sent_cycle[data]) begin
        raced++;
        snoop = seen_index(SEEN_SNOOP_INV, core, addr, port_seen[wbdata].cycle);
        if (snoop >= 0 && port_seen[snoop].cycle < port_seen[wback].cycle) recalled++;
      end

      // the old owner reads the new value back
      core_run(core, CMD_LOAD, addr);
    end
    $display("FwdGetX met a WbData in flight %0d times, %0d of them with a recall snoop", raced,
             recalled);
    expect_that(raced > 0, "no FwdGetX met a WbData in flight");
  endtask

  // Inv for a line whose FwdGetS was served from the buffer, before the PutM reaches the home
  task automatic test_wb_inv_buffer();
    power_on();
    port_watch = 1;
    for (int round = 0; round < NUM_BANKS; round++) begin
      line_addr_t addr;
      int filler;
      addr = line_at(round, 100 + round, 'h800);
      core_run(round, CMD_STORE, addr);
      core_run(round, CMD_EVICT, addr);
      wait_quiet();
      hold_message(MSG_PUTM, DUT_NODE, addr, 0, 600, 1);
      filler = 0;
      while (count_sent(MSG_PUTM, addr, 0) == 0 && filler < 3 * NUM_WAYS) begin
        core_run((round + 1 + filler) % NUM_CORES, CMD_LOAD, line_at(round, 100 + round,
                                                                      'h801 + filler));
        cycles(10);
        filler++;
      end
      expect_that(count_sent(MSG_PUTM, addr, 0) == 1, "the dirty line was not evicted");

      // cluster 1 reads it from the buffer, then cluster 2 writes it
      remote_run(0, CMD_LOAD, addr);
      expect_that(received_for(MSG_WBACK, addr) == 0 && count_sent(MSG_SHWB, addr, 0) == 1,
                  "the FwdGetS was not served from the buffer");
      remote_run(1, CMD_STORE, addr);
      expect_that(received_for(MSG_INV, addr) == 1, $sformatf(
                  "%0d Inv for %s", received_for(MSG_INV, addr), hex_addr(addr)));
      expect_that(count_sent(MSG_INVACK, addr, 0) == 1, $sformatf(
                  "no InvAck for %s, which the cluster keeps nowhere but the buffer", hex_addr(addr)));
      // a hung line would only repeat itself in the later rounds
      if (errors > 0) break;
      wait_quiet();
      core_run(round + 4, CMD_LOAD, addr);
    end
  endtask

  // write-heavy random traffic over two overfull sets
  task automatic test_wb_write_heavy();
    int putm;
    int wbdata;
    int served;
    int nacked;
    pool.delete();
    for (int i = 0; i < 20; i++) pool.push_back(line_at(1, 5, 'h40 + i));
    for (int i = 0; i < 20; i++) pool.push_back(line_at(3, 9, 'h80 + i));
    for (int i = 0; i < 8; i++) pool.push_back(line_at(i % NUM_BANKS, 30 + i, 'hC0 + i));
    rc_issue_pct = 10;
    power_on();
    port_watch = 1;

    // a PutM that reaches the home late lets forwards find its line in the buffer
    hold_message(MSG_PUTM, DUT_NODE, '0, 1, 150, -1);
    run_random(70);
    read_back_pool();

    // answers sent while the line was between its PutM and its WbAck
    served = 0;
    nacked = 0;
    foreach (dut_sent[i]) begin
      longint unsigned freed_at;
      if (dut_sent[i].hdr.msg_type != MSG_PUTM) continue;
      freed_at = cycle;
      foreach (port_seen[k])
      if (port_seen[k].kind == SEEN_WBACK && port_seen[k].cycle > dut_sent_cycle[i] &&
            port_seen[k].addr == dut_sent[i].hdr.addr &&
            port_seen[k].tag == dut_sent[i].hdr.tag) begin
        freed_at = port_seen[k].cycle;
        break;
      end
      for (int k = i + 1; k < dut_sent.size() && dut_sent_cycle[k] < freed_at; k++)
      if (dut_sent[k].hdr.addr == dut_sent[i].hdr.addr) begin
        if (dut_sent[k].hdr.msg_type inside {MSG_SHWB, MSG_SHACK, MSG_FWDACK}) served++;
        if (dut_sent[k].hdr.msg_type == MSG_NACKSD) nacked++;
      end
    end
    putm = count_sent(MSG_PUTM, '0, 1);
    wbdata = seen_count(SEEN_WBDATA);
    $display("write-back paths: %0d PutM, %0d WbData, %0d forwards served from the buffer", putm,
             wbdata, served);
    expect_that(putm > 0, "no PutM");
    expect_that(wbdata > 0, "no WbData");
    expect_that(served > 0, "no forward was served from the write-back buffer");
    expect_that(nacked == 0, $sformatf("%0d NackSD for lines in the write-back buffer", nacked));
    expect_that(received(MSG_WBACK) == putm, $sformatf(
                "%0d WbAck for %0d PutM", received(MSG_WBACK), putm));
  endtask

  // a PutM from the owner of record reaches the home after the requester's own PutM
  task automatic test_review_putm_race();
    line_addr_t addr;
    longint unsigned old_value;
    longint unsigned new_value;
    int held;
    int stale;
    int from_requester;
    int index;
    power_on();

    // the cluster is the old owner and its PutM is held
    addr = line_at(1, 26, 'hA40);
    void'(watch(addr));
    core_run(0, CMD_STORE, addr);
    core_run(0, CMD_EVICT, addr);
    wait_quiet();
    old_value = latest_value(addr);
    held = messages_held;
    hold_message(MSG_PUTM, DUT_NODE, addr, 0, HOLD_FOREVER, 1);
    hold_message(MSG_UNBLOCK, 1, addr, 0, HOLD_FOREVER, 1);
    for (int i = 0; i < 2 * NUM_WAYS; i++)
      core_do(i % NUM_CORES, CMD_LOAD, line_at(1, 26, 'hA41 + i));
    wait_for_sent(MSG_PUTM, addr, 1, 2500);
    wait_cores();
    index = sent_index(MSG_PUTM, addr, 0);
    if (index >= 0)
      expect_that(holds_value(addr, dut_sent[index].data, old_value), $sformatf(
                  "PutM of %s does not carry store %0d", hex_addr(addr), old_value));

    // cluster 1 takes the line from the write-back buffer, stores and writes it back
    remote_run(0, CMD_STORE, addr);
    wait_for_sent(MSG_FWDACK, addr, 1, 500);
    expect_that(received_for(MSG_FWDGETX, addr) == 1 && count_sent(MSG_NACKSD, addr, 0) == 0,
                "the FwdGetX was not served from the write-back buffer");
    index = sent_index(MSG_DATA, addr, 0);
    expect_that(index >= 0, "no Data for cluster 1");
    if (index >= 0)
      expect_that(dut_sent[index].hdr.dst == node_t'(1) && dut_sent[index].hdr.grant == GRANT_M &&
                      holds_value(addr, dut_sent[index].data, old_value), $sformatf(
                  "%s, expected grant M and store %0d", msg_text(dut_sent[index]), old_value));
    expect_that(messages_held == held + 2, "the PutM and cluster 1's Unblock were not both held");
    from_requester = home_putm_from_requester;
    remote_do(0, CMD_EVICT, addr);
    for (int waited = 0; waited < 500 && home_putm_from_requester == from_requester; waited++)
      @(posedge clk);
    expect_that(home_putm_from_requester == from_requester + 1,
                "cluster 1's PutM did not reach the home before its Unblock");

    // the old PutM arrives second, then the Unblock
    stale = home_stale_putm;
    expect_that(release_held(MSG_PUTM, HOME_NODE, addr, 0) == 1, "the cluster's PutM was not held");
    for (int waited = 0; waited < 500 && received_for(MSG_WBACK, addr) == 0; waited++)
      @(posedge clk);
    expect_that(received_for(MSG_WBACK, addr) == 1, "no WbAck for the cluster's PutM");
    expect_that(home_stale_putm == stale + 1, "the old owner's PutM was not taken as stale");
    expect_that(release_held(MSG_UNBLOCK, HOME_NODE, addr, 0) == 1,
                "cluster 1's Unblock was not held");
    wait_quiet();
    expect_home_memory(addr, 0);
    expect_that(watch_owner[watch(addr)] == -1, "the line kept an owner after its PutM");
    core_run(3, CMD_LOAD, addr);
    remote_run(1, CMD_LOAD, addr);

    // the cluster is the requester and cluster 1's PutM is held
    addr = line_at(2, 27, 'hA80);
    void'(watch(addr));
    remote_run(0, CMD_STORE, addr);
    wait_quiet();
    old_value = latest_value(addr);
    held = messages_held;
    hold_message(MSG_PUTM, 1, addr, 0, HOLD_FOREVER, 1);
    hold_message(MSG_UNBLOCK, DUT_NODE, addr, 0, HOLD_FOREVER, 1);
    remote_do(0, CMD_EVICT, addr);
    for (int waited = 0; waited < 100 && messages_held == held; waited++) @(posedge clk);
    expect_that(messages_held == held + 1, "cluster 1's PutM was not held");

    // a core takes the line from cluster 1's buffer and stores
    core_run(1, CMD_STORE, addr);
    new_value = latest_value(addr);
    wait_for_sent(MSG_UNBLOCK, addr, 1, 500);
    index = -1;
    foreach (dut_received[i])
      if (dut_received[i].fault == 0 && dut_received[i].hdr.msg_type == MSG_DATA &&
          dut_received[i].hdr.addr == addr)
        index = i;
    expect_that(index >= 0, "no Data reached the cluster");
    if (index >= 0)
      expect_that(dut_received[index].hdr.src == node_t'(1) &&
                      dut_received[index].hdr.grant == GRANT_M &&
                      holds_value(addr, dut_received[index].data, old_value), $sformatf(
                  "%s, expected Data from cluster 1 with grant M and store %0d",
                  msg_text(dut_received[index]), old_value));
    expect_that(messages_held == held + 2, "the Unblock was not held");

    // the cluster writes the line back before its Unblock reaches the home
    core_run(1, CMD_EVICT, addr);
    from_requester = home_putm_from_requester;
    for (int i = 0; i < 2 * NUM_WAYS; i++)
      core_do(i % NUM_CORES, CMD_LOAD, line_at(2, 27, 'hA81 + i));
    wait_for_sent(MSG_PUTM, addr, 1, 2500);
    index = sent_index(MSG_PUTM, addr, 0);
    if (index >= 0)
      expect_that(holds_value(addr, dut_sent[index].data, new_value) &&
                      index > sent_index(MSG_UNBLOCK, addr, 0), $sformatf(
                  "PutM of %s: store %0d expected, after the Unblock", hex_addr(addr), new_value));
    for (int waited = 0; waited < 500 && home_putm_from_requester == from_requester; waited++)
      @(posedge clk);
    expect_that(home_putm_from_requester == from_requester + 1,
                "the cluster's PutM did not reach the home before its Unblock");
    wait_cores();

    // cluster 1's old PutM arrives second, then the Unblock
    stale = home_stale_putm;
    expect_that(release_held(MSG_PUTM, HOME_NODE, addr, 0) == 1, "cluster 1's PutM was not held");
    for (int waited = 0; waited < 500 && !remote_idle(0); waited++) @(posedge clk);
    expect_that(remote_idle(0), "no WbAck for cluster 1's PutM");
    expect_that(home_stale_putm == stale + 1, "the old owner's PutM was not taken as stale");
    expect_that(release_held(MSG_UNBLOCK, HOME_NODE, addr, 0) == 1, "the Unblock was not held");
    wait_quiet();
    expect_home_memory(addr, 0);
    expect_that(watch_owner[watch(addr)] == -1, "the line kept an owner after its PutM");
    core_run(4, CMD_LOAD, addr);
    remote_run(1, CMD_LOAD, addr);
  endtask

  // reset scenarios kept from the protocol model, with this cluster as the one reset
  function automatic bit held_message(msg_type_e msg_type, int src, int dst, line_addr_t addr,
                                      output tb_msg_t msg);
    vnet_e vnet;
    vnet = msg_vnet(msg_type);
    for (int i = 0; i < bag[dst][vnet].size(); i++)
    if (bag[dst][vnet][i].hdr.msg_type == msg_type && int'(bag[dst][vnet][i].hdr.src) == src &&
          bag[dst][vnet][i].hdr.addr == addr && bag[dst][vnet][i].due > cycle) begin
      msg = bag[dst][vnet][i];
      return 1;
    end
    return 0;
  endfunction

  function automatic int release_from(msg_type_e msg_type, int src, int dst, line_addr_t addr,
                                      bit any_addr);
    vnet_e vnet;
    int count;
    vnet  = msg_vnet(msg_type);
    count = 0;
    for (int i = 0; i < bag[dst][vnet].size(); i++)
    if (bag[dst][vnet][i].hdr.msg_type == msg_type && int'(bag[dst][vnet][i].hdr.src) == src &&
          bag[dst][vnet][i].due > cycle && (any_addr || bag[dst][vnet][i].hdr.addr == addr)) begin
      bag[dst][vnet][i].due = cycle;
      count++;
    end
    return count;
  endfunction

  // The shadow memory is not marked lost here, so a line the home does not poison must
  // still read the latest store.
  task automatic cache_reset_pulse();
    rst_n <= 1'b0;
    dut_was_reset = 1;
    cluster_acked = 0;
    cycles(4);
    for (int c = 0; c < NUM_CORES; c++)
      expect_that(agent_state[c].size() == 0 && l1_busy[c] == 0 && l1_wb[c] == 0, $sformatf(
                  "l1_%0d kept %0d lines over the cache reset", c, agent_state[c].size()));
    rst_n <= 1'b1;
  endtask

  task automatic wait_home_idle(int limit);
    int waited;
    waited = 0;
    while (home_busy_lines != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    expect_that(home_busy_lines == 0, $sformatf(
                "%0d home transactions still open after %0d cycles", home_busy_lines, limit));
  endtask

  task automatic wait_home_busy(int limit);
    int waited;
    waited = 0;
    while (home_busy_lines == 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    expect_that(home_busy_lines == 1, "the home opened no transaction for the held request");
  endtask

  function automatic int last_received(msg_type_e msg_type, line_addr_t addr);
    for (int i = dut_received.size() - 1; i >= 0; i--)
    if (dut_received[i].fault == 0 && dut_received[i].hdr.msg_type == msg_type &&
          dut_received[i].hdr.addr == addr)
      return i;
    return -1;
  endfunction

  // the cluster stores after a GrantX and is reset before its Unblock reaches the home
  task automatic test_case_model_reset_upgrade_granted();
    line_addr_t addr;
    int poisoned;
    int w;
    power_on();
    addr = line_at(0, 70, 'hB00);
    w = watch(addr);
    remote_run(0, CMD_LOAD, addr);
    core_run(0, CMD_LOAD, addr);
    wait_quiet();
    expect_that(get_state(NUM_CORES, addr) == CL_S && get_state(0, addr) == CL_S,
                "cluster 1 and l1_0 do not share the line");

    hold_message(MSG_UNBLOCK, DUT_NODE, addr, 0, 20000, 1);
    core_run(0, CMD_STORE, addr);
    wait_for_sent(MSG_UNBLOCK, addr, 2, 2000);
    expect_that(received_for(MSG_GRANTX, addr) == 1, "the Upg was not answered with GrantX");
    expect_that(home_busy_lines == 1 && watch_poison[w] == 0,
                "the home closed the Upg before its Unblock");

    cache_reset_pulse();
    wait_open();
    wait_home_idle(100);
    expect_home_memory(addr, 1);
    expect_that(watch_owner[w] == -1, "the reset cluster is still the owner");
    expect_that(release_from(MSG_UNBLOCK, DUT_NODE, HOME_NODE, addr, 0) == 1,
                "the old Unblock was not held");
    wait_quiet();
    expect_that(home_busy_lines == 0 && watch_poison[w] == 1, "the old Unblock was taken");

    // the lost store is never read back
    poisoned = remote_poisoned_lines;
    remote_run(1, CMD_LOAD, addr);
    expect_that(remote_poisoned_lines == poisoned + 1, "cluster 2 did not read the line poisoned");
    core_run(1, CMD_LOAD, addr);
    expect_that(l1_last_poison[1] == '1, "l1_1 did not read the line poisoned");
    core_run(2, CMD_STORE, addr);
    remote_run(0, CMD_LOAD, addr);
    core_run(3, CMD_LOAD, addr);
    wait_quiet();
    expect_only_classes(8'h04);
  endtask

  // the cluster answers FwdGetS and is reset before its ShAck reaches the home
  task automatic test_case_model_reset_forward_target();
    line_addr_t addr;
    tb_msg_t msg;
    int w;
    int index;
    power_on();
    addr = line_at(1, 71, 'hB40);
    w = watch(addr);
    core_run(0, CMD_LOAD, addr);
    wait_quiet();
    expect_that(watch_owner[w] == DUT_NODE, "the cluster does not own the line");

    hold_message(MSG_SHACK, DUT_NODE, addr, 0, 20000, 1);
    hold_message(MSG_DATA, DUT_NODE, addr, 0, 20000, 1);
    hold_message(MSG_DATA, HOME_NODE, addr, 0, 20000, 1);
    remote_do(0, CMD_LOAD, addr);
    wait_for_sent(MSG_SHACK, addr, 1, 2000);
    index = sent_index(MSG_DATA, addr, 0);
    expect_that(index >= 0 && dut_sent[index].hdr.grant == GRANT_S && !dut_sent[index].poison,
                "the FwdGetS was not answered with clean Data grant S");

    // the home counts the forward as NackSD and serves cluster 1 poisoned, with grant S
    cache_reset_pulse();
    wait_open();
    expect_that(held_message(MSG_DATA, HOME_NODE, 1, addr, msg) && msg.hdr.grant == GRANT_S &&
                    msg.poison, "the home did not send cluster 1 the poisoned line with grant S");
    expect_that(home_busy_lines == 1, "the home closed the GetS before its Unblock");

    // the owner's Data arrives first and is kept, the home's is dropped
    expect_that(release_from(MSG_DATA, DUT_NODE, 1, addr, 0) == 1, "the owner's Data was not held");
    for (int waited = 0; waited < 2000 && !remote_idle(0); waited++) @(posedge clk);
    expect_that(remote_idle(0), "cluster 1 did not take the owner's Data");
    wait_home_idle(500);
    expect_that(release_from(MSG_DATA, HOME_NODE, 1, addr, 0) == 1, "the home's Data was not held");
    expect_that(release_from(MSG_SHACK, DUT_NODE, HOME_NODE, addr, 0) == 1,
                "the old ShAck was not held");
    wait_quiet();
    expect_home_memory(addr, 1);
    expect_that(watch_owner[w] == -1 && get_state(NUM_CORES, addr) == CL_S, $sformatf(
                "home owner %0d and cluster 1 in %s, expected no owner and S",
                watch_owner[w],
                get_state(
                    NUM_CORES, addr
                ).name()
                ));

    // cluster 1 is a sharer, so the reset cluster reads from memory and no forward is sent
    core_run(1, CMD_LOAD, addr);
    index = last_received(MSG_DATA, addr);
    expect_that(index >= 0 && dut_received[index].hdr.src == HOME_NODE &&
                    dut_received[index].hdr.grant == GRANT_S && dut_received[index].poison,
                "the reset cluster was not served the poisoned line with grant S by the home");
    expect_that(l1_last_poison[1] == '1, "l1_1 did not read the line poisoned");
    expect_that(get_state(NUM_CORES, addr) == CL_S, "cluster 1 lost its copy");
    remote_run(0, CMD_LOAD, addr);
    core_run(2, CMD_STORE, addr);
    remote_run(1, CMD_LOAD, addr);
    remote_run(0, CMD_LOAD, addr);
    wait_quiet();
    expect_only_classes(8'h04);
  endtask

  // A GetX sent before the cache reset reaches the home ahead of the ClusterReset, and its
  // FwdGetX reaches the owner after it. A store that the owner makes in between is
  // carried to the reset cluster and lost.
  task automatic reset_stale_request(bit late_store);
    line_addr_t addr;
    int counts[NUM_ERR_CLASSES];
    int resets;
    int poisoned;
    int w;
    power_on();
    addr = line_at(late_store ? 3 : 2, 72, late_store ? 'hBC0 : 'hB80);
    w = watch(addr);
    remote_run(0, late_store ? CMD_LOAD : CMD_STORE, addr);
    wait_quiet();
    expect_that(watch_owner[w] == 1, "cluster 1 does not own the line");

    resets = count_sent(MSG_CLRESET, '0, 1);
    hold_message(MSG_GETX, DUT_NODE, addr, 0, 20000, 1);
    hold_message(MSG_CLRESET, DUT_NODE, '0, 1, 20000, 1);
    hold_message(MSG_FWDGETX, HOME_NODE, addr, 0, 20000, 1);
    core_do(0, CMD_STORE, addr);
    wait_for_sent(MSG_GETX, addr, 1, 2000);
    cache_reset_pulse();
    for (int waited = 0; waited < 2000 && count_sent(MSG_CLRESET, '0, 1) == resets; waited++)
      @(posedge clk);
    expect_that(count_sent(MSG_CLRESET, '0, 1) == resets + 1, "no ClusterReset after the reset");

    // the old GetX first, then the ClusterReset
    expect_that(release_from(MSG_GETX, DUT_NODE, HOME_NODE, addr, 0) == 1, "the GetX was not held");
    wait_home_busy(200);
    expect_that(release_from(MSG_CLRESET, DUT_NODE, HOME_NODE, '0, 1) == 1,
                "the ClusterReset was not held");
    wait_open();
    cycles(20);
    expect_that(home_busy_lines == 1 && watch_poison[w] == 0,
                "the home did not wait for the owner's answer with the line unpoisoned");

    if (late_store) remote_run(0, CMD_STORE, addr);
    expect_that(release_from(MSG_FWDGETX, HOME_NODE, 1, addr, 0) == 1, "the FwdGetX was not held");
    wait_home_idle(500);
    expect_that(watch_poison[w] == 1 && watch_owner[w] == -1, $sformatf(
                "after the FwdAck the home poison is %0d and owner %0d, expected 1 and none",
                watch_poison[w],
                watch_owner[w]
                ));
    wait_quiet();
    read_counters(counts);
    expect_that(counts[ERRC_STALE] >= 1, $sformatf(
                "the owner's Data under the old epoch was not dropped as stale, counters%s",
                counts_text(
                    counts
                )));

    // the owner's store is never read back
    poisoned = remote_poisoned_lines;
    remote_run(1, CMD_LOAD, addr);
    expect_that(remote_poisoned_lines == poisoned + 1, "cluster 2 did not read the line poisoned");
    core_run(1, CMD_LOAD, addr);
    expect_that(l1_last_poison[1] == '1, "l1_1 did not read the line poisoned");
    core_run(1, CMD_STORE, addr);
    remote_run(0, CMD_LOAD, addr);
    core_run(2, CMD_LOAD, addr);
    wait_quiet();
    expect_only_classes(8'h04);
  endtask

  task automatic test_case_model_reset_stale_request();
    reset_stale_request(0);
  endtask

  task automatic test_case_model_reset_late_owner_store();
    reset_stale_request(1);
  endtask

  // remote fills met by a reused ID, a full response buffer, a full write-back buffer,
  // stale or bad answers and poison
  localparam int PINNED_ID = 5;

  function automatic int seen_cycle(seen_kind_e kind, int core, line_addr_t addr,
                                    longint unsigned from = 0);
    int index;
    index = seen_index(kind, core, addr, from);
    return index < 0 ? -1 : int'(port_seen[index].cycle);
  endfunction

  function automatic int first_seen_after(seen_kind_e kind, longint unsigned from);
    foreach (port_seen[i]) if (port_seen[i].kind == kind && port_seen[i].cycle >= from) return i;
    return -1;
  endfunction

  function automatic int sent_cycle(msg_type_e msg_type, line_addr_t addr, int from = 0);
    int index;
    index = sent_index(msg_type, addr, from);
    return index < 0 ? -1 : int'(dut_sent_cycle[index]);
  endfunction

  function automatic int received_cycle(msg_type_e msg_type, line_addr_t addr);
    int index;
    index = last_received(msg_type, addr);
    return index < 0 ? -1 : int'(dut_received_cycle[index]);
  endfunction

  function automatic int last_sent(msg_type_e msg_type, line_addr_t addr);
    for (int i = dut_sent.size() - 1; i >= 0; i--)
    if (dut_sent[i].hdr.msg_type == msg_type && dut_sent[i].hdr.addr == addr) return i;
    return -1;
  endfunction

  task automatic wait_received(msg_type_e msg_type, line_addr_t addr, int limit);
    for (int waited = 0; waited < limit && last_received(msg_type, addr) < 0; waited++)
      @(posedge clk);
    if (last_received(msg_type, addr) < 0)
      fail(test_name, $sformatf(
           "no %s for %s reached the cluster within %0d cycles", msg_type.name(), hex_addr(addr),
           limit));
  endtask

  task automatic wait_held(msg_type_e msg_type, int src, line_addr_t addr, int limit,
                           output tb_msg_t msg);
    bit found;
    found = 0;
    for (int waited = 0; waited < limit && !found; waited++) begin
      found = held_message(msg_type, src, DUT_NODE, addr, msg);
      if (!found) @(posedge clk);
    end
    if (!found)
      fail(test_name, $sformatf("no %s for %s held within %0d cycles", msg_type.name(), hex_addr(addr
           ), limit));
  endtask

  // a copy straight onto the cluster's port, with the CRC it carries
  function automatic void inject_as_is(tb_msg_t msg, int fault);
    msg.fault = fault;
    msg.due   = cycle;
    bag[DUT_NODE][msg.vnet].push_back(msg);
  endfunction

  // The CRC is left as sent, so the copy fails the port check.
  function automatic tb_msg_t bad_crc_copy(tb_msg_t msg);
    msg.data[17]  ^= 1'b1;
    msg.data[300] ^= 1'b1;
    return msg;
  endfunction

  function automatic int poison_held(int src, line_addr_t addr);
    int count;
    count = 0;
    for (int i = 0; i < bag[DUT_NODE][VNET_DAT].size(); i++)
    if (bag[DUT_NODE][VNET_DAT][i].hdr.msg_type == MSG_DATA &&
          int'(bag[DUT_NODE][VNET_DAT][i].hdr.src) == src &&
          bag[DUT_NODE][VNET_DAT][i].hdr.addr == addr && bag[DUT_NODE][VNET_DAT][i].due > cycle) begin
      bag[DUT_NODE][VNET_DAT][i].poison = 1'b1;
      bag[DUT_NODE][VNET_DAT][i].crc = msg_crc(bag[DUT_NODE][VNET_DAT][i]);
      count++;
    end
    return count;
  endfunction

  // lines the L2 holds dirty with no L1 copy
  task automatic make_resident(line_addr_t lines[$], int core);
    foreach (lines[i]) begin
      core_do(core, CMD_STORE, lines[i]);
      core_do(core, CMD_EVICT, lines[i]);
    end
    wait_quiet();
  endtask

  // The core stops taking responses and its hits fill its response buffer.
  task automatic fill_rsp_buffer(int core, line_addr_t hits[$]);
    int taken;
    rsp_hold[core] = 1;
    foreach (hits[i]) core_do(core, CMD_LOAD, hits[i]);
    taken = 0;
    for (int waited = 0; waited < 300 && taken < hits.size(); waited++) begin
      @(posedge clk);
      taken = 0;
      foreach (hits[i]) if (seen_index(SEEN_CORE_REQ, core, hits[i]) >= 0) taken++;
    end
    expect_that(taken == hits.size(), $sformatf(
                "l1_%0d: %0d of %0d hits taken", core, taken, hits.size()));
    cycles(30);
  endtask

  // The reader merges on the owner's miss and then fills its response buffer. The owner's
  // ID reads the second line once the Data for the first has arrived.
  task automatic merge_then_reuse(int owner, int reader, line_addr_t first, line_addr_t second,
                                  line_addr_t hits[$], output longint unsigned data_at);
    hold_message(MSG_DATA, HOME_NODE, first, 0, HOLD_FOREVER, 1);
    core_do(owner, CMD_LOAD, first);
    wait_for_sent(MSG_GETS, first, 1, 300);
    core_do(reader, CMD_LOAD, first);
    cycles(20);
    fill_rsp_buffer(reader, hits);
    core_do(owner, CMD_LOAD, second);
    expect_that(release_from(MSG_DATA, HOME_NODE, DUT_NODE, first, 0) == 1,
                "the home's Data was not held");
    wait_received(MSG_DATA, first, 400);
    data_at = cycle;
    for (int waited = 0; waited < 300 && seen_index(SEEN_CORE_REQ, owner, second) < 0; waited++)
      @(posedge clk);
  endtask

  function automatic void hammer(int core, line_addr_t first, line_addr_t second, int count);
    for (int i = 0; i < count; i++) begin
      core_do(core, CMD_LOAD, first);
      core_do(core, CMD_LOAD, second);
      core_do(core, CMD_EVICT, first);
      core_do(core, CMD_EVICT, second);
    end
  endfunction

  function automatic bit same_entry(line_addr_t first, line_addr_t second);
    int a;
    int b;
    a = last_sent(MSG_GETS, first);
    b = last_sent(MSG_GETS, second);
    return a >= 0 && b >= 0 && dut_sent[a].hdr.tag.entry == dut_sent[b].hdr.tag.entry;
  endfunction

  // A FwdGetX for a line the cluster dropped clean reaches the cluster around the cycle the
  // owner's ID misses on that line, while the fill of the ID's previous miss is held in its
  // bank by passes to the same set.
  task automatic test_remote_reuse_forward();
    line_addr_t dropped[$];
    line_addr_t spin[$];
    quiet_channels();
    fabric_jitter = 0;
    power_on();
    port_watch = 1;

    // clean lines pushed out of the L2 by fillers that stay in the L1s
    for (int half = 0; half < 2; half++) begin
      for (int i = 0; i < 8; i++) begin
        line_addr_t addr;
        addr = line_at(2, 91 + half, 'h300 + 8 * half + i);
        dropped.push_back(addr);
        core_run(0, CMD_LOAD, addr);
        core_run(0, CMD_EVICT, addr);
      end
      for (int i = 0; i < NUM_WAYS; i++)
        core_do(1 + i % (NUM_CORES - 1), CMD_LOAD, line_at(2, 91 + half, 'h340 + 16 * half + i));
      wait_quiet();
    end
    expect_that(count_sent(MSG_PUTM, '0, 1) == 0, "a clean line was written back");

    for (int i = 0; i < 10; i++) spin.push_back(line_at(1, 90, 'h3C0 + i));
    make_resident(spin, 7);

    l1_id_pick[0] = PINNED_ID;
    foreach (dropped[k]) begin
      line_addr_t first;
      tb_msg_t held;
      longint unsigned data_at;
      longint unsigned begin_at;
      int forward_at;
      int mark;
      first = line_at(1, 90, 'h380 + k);
      hold_message(MSG_FWDGETX, HOME_NODE, dropped[k], 0, HOLD_FOREVER, 1);
      remote_do(0, CMD_STORE, dropped[k]);
      wait_held(MSG_FWDGETX, HOME_NODE, dropped[k], 300, held);

      // the ID's next request goes out right after its GrantAck
      begin_at = cycle;
      mark = dut_sent.size();
      core_do(0, CMD_LOAD, first);
      core_do(0, CMD_LOAD, dropped[k]);
      for (int c = 2; c < 7; c++) hammer(c, spin[2*(c-2)], spin[2*(c-2)+1], 12);
      wait_received(MSG_DATA, first, 400);
      data_at = cycle;
      cycles(k);
      expect_that(release_from(MSG_FWDGETX, HOME_NODE, DUT_NODE, dropped[k], 0) == 1,
                  "the FwdGetX was not held");
      wait_core(0);
      wait_quiet();

      forward_at = received_cycle(MSG_FWDGETX, dropped[k]);
      $display(
          "offset %0d: Data for %s taken at %0d, beat 0 at %0d, GrantAck at %0d, next request taken at %0d, its GetS at %0d, FwdGetX taken at %0d, NackSD at %0d",
          k, hex_addr(first), data_at, seen_cycle(SEEN_CORE_DATA, 0, first), seen_cycle(
          SEEN_GRANTACK, 0, first), seen_cycle(SEEN_CORE_REQ, 0, dropped[k], begin_at),
          sent_cycle(MSG_GETS, dropped[k], mark), forward_at, sent_cycle(MSG_NACKSD, dropped[k]));
      expect_that(same_entry(first, dropped[k]), "the two misses did not use one RAC entry");
      expect_that(received_for(MSG_FWDGETX, dropped[k]) == 1 &&
                      count_sent(MSG_NACKSD, dropped[k], 0) == 1, $sformatf(
                  "%s: %0d FwdGetX, %0d NackSD", hex_addr(dropped[k]), received_for(
                  MSG_FWDGETX, dropped[k]), count_sent(MSG_NACKSD, dropped[k], 0)));
      expect_that(get_state(0, dropped[k]) != CL_I, "the reused ID's read did not complete");
      core_run(0, CMD_EVICT, first);
      if (errors > 0) break;
    end
    l1_id_pick[0] = -1;
    foreach (dropped[k]) remote_do(1, CMD_LOAD, dropped[k]);
    wait_quiet();
  endtask

  // A reader merged on a fill cannot be served because its core's response buffer is full.
  // The owner's ID misses again and a third core reads the new line.
  task automatic test_remote_merge_full_buffer();
    line_addr_t hits[$];
    quiet_channels();
    fabric_jitter = 0;
    power_on();
    port_watch = 1;
    for (int round = 0; round < 4; round++) begin
      line_addr_t first;
      line_addr_t second;
      longint unsigned data_at;
      longint unsigned released_at;
      hits.delete();
      for (int i = 0; i < RSP_LINES; i++) hits.push_back(line_at(i % 2 ? 2 : 0, 210 + i, 'h500 + 8 * round + i));
      make_resident(hits, 6);
      first  = line_at(1, 100 + round, 'h540 + round);
      second = line_at(3, 104 + round, 'h560 + round);
      l1_id_pick[0] = PINNED_ID;

      merge_then_reuse(0, 1, first, second, hits, data_at);

      // core 2 reads the ID's new line
      cycles(2 * round);
      core_do(2, CMD_LOAD, second);
      cycles(150);
      released_at = cycle;
      rsp_hold[1] = 0;
      wait_cores();
      wait_quiet();
      l1_id_pick[0] = -1;

      $display(
          "round %0d: Data for %s taken at %0d, owner's beat 0 at %0d, GrantAck at %0d, next request taken at %0d, its GetS at %0d, core 2's request at %0d, reader's buffer freed at %0d, reader's beat 0 at %0d, core 2's beat 0 at %0d",
          round, hex_addr(first), data_at, seen_cycle(SEEN_CORE_DATA, 0, first), seen_cycle(
          SEEN_GRANTACK, 0, first), seen_cycle(SEEN_CORE_REQ, 0, second), sent_cycle(
          MSG_GETS, second), seen_cycle(SEEN_CORE_REQ, 2, second), released_at, seen_cycle(
          SEEN_CORE_DATA, 1, first), seen_cycle(SEEN_CORE_DATA, 2, second));
      expect_that(count_sent(MSG_GETS, first, 0) == 1, "core 1's read did not merge");
      expect_that(same_entry(first, second), "the two misses did not use one RAC entry");
      expect_that(get_state(1, first) == CL_S && get_state(0, second) != CL_I &&
                      get_state(2, second) != CL_I, "a read did not complete");
      core_run(1, CMD_EVICT, first);
      core_run(0, CMD_EVICT, first);
      if (errors > 0) break;
    end
  endtask

  // a miss whose dirty victim waits for a write-back buffer entry when its Data arrives
  task automatic test_remote_victim_wbb_full();
    line_addr_t dirty[$];
    line_addr_t owned[$];
    line_addr_t fresh;
    int loads;
    int victim;
    int index;
    int freed;
    longint unsigned data_at;
    longint unsigned released_at;
    longint unsigned freed_at;
    power_on();
    port_watch = 1;
    for (int i = 0; i < NUM_WAYS; i++) dirty.push_back(line_at(2, 72, 'h700 + i));
    make_resident(dirty, 5);

    // core 3 holds a whole set of another bank in M
    for (int i = 0; i < NUM_WAYS; i++) begin
      owned.push_back(line_at(1, 73, 'h740 + i));
      core_do(3, CMD_STORE, owned[i]);
    end
    wait_quiet();

    // sixteen dirty victims fill the write-back buffer, which stays full
    hold_message(MSG_PUTM, DUT_NODE, '0, 1, HOLD_FOREVER, -1);
    hold_message(MSG_WBACK, HOME_NODE, '0, 1, HOLD_FOREVER, -1);
    loads = 0;
    while (count_sent(MSG_PUTM, '0, 1) < NUM_WBB && loads < 3 * NUM_WAYS) begin
      core_run(loads % NUM_CORES, CMD_LOAD, line_at(2, 72, 'h780 + loads));
      loads++;
    end
    cycles(50);
    expect_that(count_sent(MSG_PUTM, '0, 1) == NUM_WBB, $sformatf(
                "%0d PutM, expected %0d", count_sent(MSG_PUTM, '0, 1), NUM_WBB));

    // the miss's victim is one of core 3's lines
    fresh = line_at(1, 73, 'h760);
    core_do(3, CMD_LOAD, fresh);
    wait_received(MSG_DATA, fresh, 500);
    data_at = cycle;
    cycles(300);
    victim = -1;
    foreach (owned[i]) if (seen_index(SEEN_SNOOP_INV, 3, owned[i]) >= 0) victim = i;
    expect_that(victim >= 0, "no back-invalidation of core 3's lines");
    expect_that(get_state(3, fresh) == CL_I && seen_index(SEEN_CORE_DATA, 3, fresh) < 0,
                "the line was given to the core while its dirty victim had no buffer entry");
    expect_that(count_sent(MSG_PUTM, '0, 1) == NUM_WBB, "a PutM left a full buffer");

    // the buffer drains
    released_at = cycle;
    stop_holding(MSG_PUTM, DUT_NODE);
    stop_holding(MSG_WBACK, HOME_NODE);
    freed = release_held(MSG_PUTM, HOME_NODE, '0, 1) + release_held(MSG_WBACK, DUT_NODE, '0, 1);
    wait_core(3);
    wait_quiet();
    index = first_seen_after(SEEN_WBACK, released_at);
    freed_at = index >= 0 ? port_seen[index].cycle : cycle;
    $display(
        "Data for %s taken at %0d, buffer full since %0d PutM, released %0d held messages at %0d, first WbAck at %0d, victim %s PutM at %0d, beat 0 at %0d",
        hex_addr(fresh), data_at, NUM_WBB, freed, released_at, freed_at, victim >= 0 ? hex_addr(
        owned[victim]) : "none", victim >= 0 ? sent_cycle(MSG_PUTM, owned[victim]) : -1,
        seen_cycle(SEEN_CORE_DATA, 3, fresh));
    expect_that(get_state(3, fresh) != CL_I, "the miss did not complete");
    expect_that(seen_cycle(SEEN_CORE_DATA, 3, fresh) > int'(freed_at),
                "the line reached the core before a buffer entry was free");
    if (victim >= 0) begin
      index = sent_index(MSG_PUTM, owned[victim], 0);
      expect_that(index >= 0 && dut_sent_cycle[index] > released_at, $sformatf(
                  "no PutM for the victim %s after the buffer drained", hex_addr(owned[victim])));
    end
    foreach (owned[i]) remote_do(i % NUM_REMOTE, CMD_LOAD, owned[i]);
    foreach (dirty[i]) remote_do(i % NUM_REMOTE, CMD_LOAD, dirty[i]);
    wait_quiet();
    foreach (owned[i]) core_do(i % NUM_CORES, CMD_LOAD, owned[i]);
    wait_quiet();
  endtask

  // old and bad Data answers for an entry whose next request is out
  task automatic test_remote_stale_data();
    line_addr_t addr;
    line_addr_t next;
    line_addr_t hits[$];
    tb_msg_t old;
    tb_msg_t held;
    int counts[NUM_ERR_CLASSES];
    int bad_crc;
    int stale;
    longint unsigned data_at;
    longint unsigned released_at;
    quiet_channels();
    fabric_jitter = 0;
    power_on();
    port_watch = 1;
    reg_write(REG_CNT_CLEAR, 32'h1FF);
    bad_crc = 0;
    stale = 0;
    l1_id_pick[4] = PINNED_ID;

    // the entry reads a line, loses it to cluster 1 and reads it again
    addr = line_at(0, 110, 'h900);
    core_run(4, CMD_LOAD, addr);
    old = dut_received[last_received(MSG_DATA, addr)];
    remote_run(0, CMD_STORE, addr);
    remote_run(0, CMD_EVICT, addr);
    wait_quiet();
    hold_message(MSG_DATA, HOME_NODE, addr, 0, 300, 1);
    core_do(4, CMD_LOAD, addr);
    wait_for_sent(MSG_GETS, addr, 2, 300);
    wait_held(MSG_DATA, HOME_NODE, addr, 100, held);
    expect_that(held.hdr.tag.entry == old.hdr.tag.entry && held.hdr.tag.gen != old.hdr.tag.gen,
                $sformatf("old %s, new %s", msg_text(old), msg_text(held)));

    // a copy of the previous Data, then a copy of the new one with a bad CRC
    inject_as_is(old, 2);
    stale++;
    cycles(40);
    expect_that(get_state(4, addr) == CL_I, "the previous request's Data answered the new one");
    inject_as_is(bad_crc_copy(held), 1);
    bad_crc++;
    cycles(40);
    expect_that(get_state(4, addr) == CL_I, "a Data with a bad CRC answered the request");
    $display("%s: Data of generation %0d and a bad CRC copy of generation %0d sent while generation %0d waits",
             hex_addr(addr), old.hdr.tag.gen, held.hdr.tag.gen, held.hdr.tag.gen);
    void'(release_from(MSG_DATA, HOME_NODE, DUT_NODE, addr, 0));
    wait_core(4);
    wait_quiet();

    // the same while a reader of the previous fill waits with a full response buffer
    for (int i = 0; i < RSP_LINES; i++) hits.push_back(line_at(i % 2 ? 2 : 3, 220 + i, 'h940 + i));
    make_resident(hits, 6);
    addr = line_at(1, 111, 'h980);
    next = line_at(2, 112, 'h9C0);
    merge_then_reuse(4, 5, addr, next, hits, data_at);
    cycles(10);
    held = dut_received[last_received(MSG_DATA, addr)];
    inject_as_is(bad_crc_copy(held), 1);
    bad_crc++;
    cycles(20);
    inject_as_is(old, 3);
    stale++;
    cycles(40);
    released_at = cycle;
    rsp_hold[5] = 0;
    wait_cores();
    wait_quiet();
    $display("%s: bad CRC copy and an old Data of the entry sent while core 5 waits to be served, next request taken at %0d, its GetS at %0d, core 5 served at %0d after taking responses again at %0d",
             hex_addr(addr), seen_cycle(SEEN_CORE_REQ, 4, next), sent_cycle(MSG_GETS, next),
             seen_cycle(SEEN_CORE_DATA, 5, addr), released_at);
    l1_id_pick[4] = -1;
    expect_that(get_state(5, addr) == CL_S && get_state(4, next) != CL_I, "a read did not complete");

    read_counters(counts);
    $display("class counters:%s", counts_text(counts));
    expect_that(counts[ERRC_INTEGRITY] == bad_crc, $sformatf(
                "%0d CRC errors counted, %0d sent", counts[ERRC_INTEGRITY], bad_crc));
    expect_that(counts[ERRC_STALE] + counts[ERRC_PROTOCOL] == stale, $sformatf(
                "%0d stale and protocol errors counted for %0d old Data", counts[ERRC_STALE] + counts[
                ERRC_PROTOCOL], stale));
    expect_only_classes(8'h15);
    remote_run(1, CMD_LOAD, addr);
    core_run(2, CMD_LOAD, next);
  endtask

  // poisoned Data for a fill with a merged reader, on the direct path and through the engine
  task automatic test_remote_poison_merge();
    line_addr_t hits[$];
    quiet_channels();
    fabric_jitter = 0;
    poison_ok = 1;
    power_on();
    port_watch = 1;
    for (int i = 0; i < RSP_LINES; i++) hits.push_back(line_at(i % 2 ? 2 : 3, 230 + i, 'hA00 + i));
    make_resident(hits, 6);
    for (int round = 0; round < 2; round++) begin
      line_addr_t addr;
      int index;
      addr = line_at(1, 120 + round, 'hA40 + round);
      hold_message(MSG_DATA, HOME_NODE, addr, 0, HOLD_FOREVER, 1);
      core_do(0, CMD_LOAD, addr);
      wait_for_sent(MSG_GETS, addr, 1, 300);
      core_do(1, CMD_LOAD, addr);
      cycles(20);
      if (round == 1) fill_rsp_buffer(0, hits);
      expect_that(poison_held(HOME_NODE, addr) == 1, "the home's Data was not held");
      void'(release_from(MSG_DATA, HOME_NODE, DUT_NODE, addr, 0));
      wait_received(MSG_DATA, addr, 100);
      cycles(40);
      rsp_hold[0] = 0;
      wait_cores();
      wait_quiet();
      $display("round %0d, %s: poisoned Data taken at %0d, owner's beat 0 at %0d (%s), reader's at %0d",
               round, hex_addr(addr), received_cycle(MSG_DATA, addr), seen_cycle(
               SEEN_CORE_DATA, 0, addr), round == 1 ? "buffer full" : "buffer empty",
               seen_cycle(SEEN_CORE_DATA, 1, addr));
      expect_that(count_sent(MSG_GETS, addr, 0) == 1, "the reader did not merge");
      for (int c = 0; c < 2; c++) begin
        index = seen_index(SEEN_CORE_DATA, c, addr);
        expect_that(get_state(c, addr) == CL_S && index >= 0 && port_seen[index].snoop_tag == 1,
                    $sformatf("l1_%0d: %s, beat 0 %s", c, get_state(c, addr).name(),
                              index >= 0 && port_seen[index].snoop_tag == 1 ? "poisoned" : "clean"));
      end

      // hits after the fill, from a core that had no copy
      for (int c = 2; c < 4; c++) begin
        core_run(c, CMD_LOAD, addr);
        expect_that(l1_last_poison[c] == 2'b11, $sformatf(
                    "hit by l1_%0d: beats poisoned %b", c, l1_last_poison[c]));
        core_run(c, CMD_EVICT, addr);
      end
      core_run(0, CMD_EVICT, addr);
      core_run(1, CMD_EVICT, addr);
      core_run(4, CMD_LOAD, addr);
      expect_that(l1_last_poison[4] == 2'b11, $sformatf(
                  "hit with no L1 copy left: beats poisoned %b", l1_last_poison[4]));

      // a forward takes the line out of the cluster
      remote_run(round, CMD_LOAD, addr);
      wait_quiet();
      index = last_sent(MSG_DATA, addr);
      expect_that(index >= 0 && dut_sent[index].poison, "the Data for the forward is not poisoned");
    end
    $display("poisoned beats at the L1s %0d, poisoned lines sent %0d", l1_poisoned_beats,
             dut_poisoned_lines);
  endtask

  // a Data that fails its CRC, ahead of the original, which the fabric still delivers
  task automatic test_remote_corrupt_data();
    line_addr_t addr;
    tb_msg_t held;
    int counts[NUM_ERR_CLASSES];
    log_record_t records[$];
    int overflow;
    int copies;
    quiet_channels();
    power_on();
    port_watch = 1;
    reg_write(REG_CNT_CLEAR, 32'h1FF);
    copies = 0;
    for (int round = 0; round < NUM_BANKS; round++) begin
      int waited;
      int bad_at;
      addr = line_at(round, 130, 'hB00 + round);
      hold_message(MSG_DATA, HOME_NODE, addr, 0, 400, 1);
      core_do(round, CMD_LOAD, addr);
      wait_held(MSG_DATA, HOME_NODE, addr, 300, held);
      inject_as_is(bad_crc_copy(held), 1);
      copies++;
      cycles(100);
      expect_that(get_state(round, addr) == CL_I, "a Data with a bad CRC answered the request");
      wait_core(round);
      waited = seen_cycle(SEEN_CORE_DATA, round, addr) - seen_cycle(SEEN_CORE_REQ, round, addr);
      bad_at = -1;
      foreach (dut_received[i])
        if (dut_received[i].fault == 1 && dut_received[i].hdr.addr == addr) bad_at = int'(dut_received_cycle[i]);
      $display("%s: bad copy taken at %0d, the original at %0d, request served after %0d cycles",
               hex_addr(addr), bad_at, received_cycle(MSG_DATA, addr), waited);
      expect_that(waited > 0 && waited <= req_bound, $sformatf(
                  "request served after %0d cycles", waited));
      remote_run(round % NUM_REMOTE, CMD_STORE, addr);
    end
    wait_quiet();
    read_counters(counts);
    $display("class counters:%s", counts_text(counts));
    expect_that(counts[ERRC_INTEGRITY] == copies, $sformatf(
                "%0d CRC errors counted, %0d sent", counts[ERRC_INTEGRITY], copies));
    expect_only_classes(8'h01);
    pop_log(records, overflow);
    expect_that(records.size() == copies && overflow == 0, $sformatf(
                "%0d log records, overflow %0d", records.size(), overflow));
    foreach (records[i])
    expect_that(records[i].syndrome == SYN_CRC, $sformatf(
                "log record %0d: %s", i, records[i].syndrome.name()));
  endtask

  // a write-back of a core with a full response buffer, in a bank kept busy by other cores' hits
  task automatic test_wb_busy_bank();
    line_addr_t hits[$];
    line_addr_t line;
    longint unsigned start;
    longint unsigned released_at;
    longint unsigned delivered;
    int written;
    int acked;
    quiet_channels();
    pool.delete();
    for (int i = 0; i < 8 * NUM_CORES; i++) pool.push_back(line_at(2, 100 + i, 'hC00 + i));
    power_on();
    port_watch = 1;
    foreach (pool[i]) begin
      core_do(i % NUM_CORES, CMD_STORE, pool[i]);
      core_do(i % NUM_CORES, CMD_EVICT, pool[i]);
    end
    for (int i = 0; i < RSP_LINES; i++) hits.push_back(line_at(i % 2 ? 1 : 3, 240 + i, 'hC40 + i));
    make_resident(hits, 5);
    line = line_at(2, 180, 'hC80);
    core_run(0, CMD_STORE, line);
    wait_quiet();

    // core 0's buffer is full when its write-back reaches the bank, which the others keep busy
    fill_rsp_buffer(0, hits);
    core_do(0, CMD_EVICT, line);
    cycles(2);
    for (int c = 1; c < NUM_CORES; c++) l1_ops_left[c] = 1_000_000;
    l1_ops_left[0] = 0;
    start = cycle;
    delivered = responses_delivered;
    l1_mode = MODE_STREAM;
    cycles(100);
    released_at = cycle;
    rsp_hold[0] = 0;
    for (int waited = 0; waited < req_bound + 100 && (l1_wb[0] != 0 || l1_busy[0] != 0); waited++)
      @(posedge clk);
    cycles(200);
    delivered = responses_delivered - delivered;
    for (int c = 1; c < NUM_CORES; c++) l1_ops_left[c] = 0;
    for (int waited = 0; waited < 2000; waited++) begin
      bit idle;
      idle = 1;
      for (int c = 1; c < NUM_CORES; c++) if (l1_busy[c] != 0) idle = 0;
      if (idle) break;
      @(posedge clk);
    end
    l1_mode = MODE_DIRECTED;
    wait_quiet();

    written = seen_cycle(SEEN_WBDATA, 0, line);
    acked = seen_cycle(SEEN_CORE_WBACK, 0, line);
    $display(
        "WbData taken at %0d, core 0 takes responses again at %0d, WbAck at %0d, %0d hits of other cores served in the %0d cycles of their stream, %0.2f a cycle",
        written, released_at, acked, delivered, cycle - start, real'(delivered) / real'(cycle - start));
    foreach (hits[i])
      $display("hit %s: beat 0 at %0d, GrantAck at %0d", hex_addr(hits[i]), seen_cycle(
               SEEN_CORE_DATA, 0, hits[i]), seen_cycle(SEEN_GRANTACK, 0, hits[i]));
    expect_that(written >= 0 && written < int'(released_at), "the WbData was not taken before the wait");
    expect_that(acked >= 0 && acked - written <= req_bound, $sformatf(
                "WbAck %0d cycles after the WbData", acked - written));
    foreach (hits[i]) begin
      int ack;
      ack = seen_cycle(SEEN_GRANTACK, 0, hits[i]);
      expect_that(ack >= 0 && ack - int'(released_at) <= req_bound, $sformatf(
                  "GrantAck for %s %0d cycles after the buffer freed", hex_addr(hits[i]), ack - int'(
                  released_at)));
    end
    remote_run(0, CMD_LOAD, line);
  endtask

  // one core streams hits to bank 0 on seven IDs while its eighth request goes to bank 3
  task automatic test_hit_other_bank();
    line_addr_t near[$];
    line_addr_t far[$];
    int asked;
    int served;
    longint unsigned delivered;
    quiet_channels();
    power_on();
    port_watch = 1;
    for (int i = 0; i < 7; i++) near.push_back(line_at(0, 150 + i, 'hD00 + i));
    for (int i = 0; i < 3; i++) far.push_back(line_at(3, 160 + i, 'hD40 + i));
    make_resident(near, 2);
    make_resident(far, 2);
    foreach (far[k]) begin
      cmd_t cmd;
      foreach (near[i]) core_do(0, CMD_LOAD, near[i]);
      for (int round = 0; round < 600; round++)
        foreach (near[i]) begin
          core_do(0, CMD_EVICT, near[i]);
          core_do(0, CMD_LOAD, near[i]);
        end
      cmd.kind = CMD_LOAD;
      cmd.addr = far[k];
      l1_cmd[0].insert(7 + 14 * (4 + k), cmd);
      delivered = responses_delivered;
      for (int waited = 0; waited < req_bound + 500 && get_state(0, far[k]) == CL_I; waited++)
        @(posedge clk);
      delivered = responses_delivered - delivered;
      l1_cmd[0].delete();
      wait_core(0);
      foreach (near[i]) core_run(0, CMD_EVICT, near[i]);
      wait_quiet();
      asked  = seen_cycle(SEEN_CORE_REQ, 0, far[k]);
      served = seen_cycle(SEEN_CORE_DATA, 0, far[k]);
      $display("%s: request taken at %0d, beat 0 at %0d, %0d hits to bank 0 served meanwhile",
               hex_addr(far[k]), asked, served, delivered);
      expect_that(asked >= 0 && served > asked && served - asked <= req_bound, $sformatf(
                  "request to bank 3 served after %0d cycles", served - asked));
      core_run(0, CMD_EVICT, far[k]);
      if (errors > 0) break;
    end
  endtask


  // a cache reset alone, with the L1s emptied
  task automatic cache_reset();
    cache_reset_release();
    wait_open();
  endtask

  task automatic cache_reset_release();
    rst_n <= 1'b0;
    dut_was_reset = 1;
    cluster_acked = 0;
    cycles(1);
    shadow_lose_all();
    cycles(10);
    rst_n <= 1'b1;
  endtask

  // one report a time, so the log order follows the injection order
  task automatic wait_raw_taken(int core, int count, string what);
    int waited;
    waited = 0;
    while (l1_raw_taken[core].size() < count && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    expect_that(l1_raw_taken[core].size() >= count, $sformatf("%s was never taken by the cluster",
                                                              what));
    cycles(20);
  endtask

  // malformed fabric messages and illegal core messages are dropped, counted and logged
  task automatic test_log_core();
    line_addr_t addr;
    tb_msg_t msg;
    req_tag_t tag;
    raw_core_t raw;
    int counts[NUM_ERR_CLASSES];
    log_record_t records[$];
    int overflow;
    longint unsigned responses;
    int sent_before;
    syndrome_e expected[$];
    logic [APB_DATA_W-1:0] data;
    power_on();
    addr = line_at(2, 21, 'hA10);
    core_run(3, CMD_STORE, addr);
    wait_quiet();
    reg_write(REG_IRQ_ENABLE, 32'h22);
    expect_that(!irq, "irq asserted before any report");
    responses = responses_delivered;
    sent_before = dut_sent.size();

    // fabric: unknown type, Nack on the forward network, Nack not from the home
    tag = '0;
    tag.cluster = cluster_t'(DUT_NODE);
    tag.epoch = dut_epoch;
    tag.entry = 7;
    msg = make_msg(MSG_NACK, HOME_NODE, DUT_NODE, addr, tag);
    msg.hdr.msg_type = msg_type_e'(5'd7);
    fabric_inject(msg);
    cycles(20);
    msg = make_msg(MSG_NACK, HOME_NODE, DUT_NODE, addr, tag);
    msg.vnet = VNET_FWD;
    fabric_inject(msg);
    cycles(20);
    msg = make_msg(MSG_NACK, 2, DUT_NODE, addr, tag);
    fabric_inject(msg);
    cycles(20);
    $display("fabric: type 7, Nack on FWD and Nack from node 2 taken at cycles %0d %0d %0d",
             dut_received_cycle[$-2], dut_received_cycle[$-1], dut_received_cycle[$]);

    // core 5: opcode 3, SnpAck with no snoop, GrantAck with no grant
    raw = '{srsp: 0, op: 2'd3, id: txn_id_t'(6), tag: '0, addr: addr};
    l1_raw[5].push_back(raw);
    wait_raw_taken(5, 1, "the opcode 3 request");
    raw = '{srsp: 1, op: SRSP_SNPACK, id: '0, tag: snp_tag_t'(9), addr: addr};
    l1_raw[5].push_back(raw);
    wait_raw_taken(5, 2, "the SnpAck");
    raw = '{srsp: 1, op: SRSP_GRANTACK, id: txn_id_t'(2), tag: '0, addr: addr};
    l1_raw[5].push_back(raw);
    wait_raw_taken(5, 3, "the GrantAck");
    $display("core 5: opcode 3 taken at cycle %0d, SnpAck at %0d, GrantAck at %0d",
             l1_raw_taken[5][0], l1_raw_taken[5][1], l1_raw_taken[5][2]);
    cycles(100);

    // nothing answered, nothing sent
    expect_that(responses_delivered == responses, $sformatf(
                "%0d core responses after the dropped messages", responses_delivered - responses));
    expect_that(dut_sent.size() == sent_before, $sformatf(
                "%0d fabric messages sent after the dropped messages", dut_sent.size() - sent_before));

    read_counters(counts);
    for (int c = 0; c < NUM_ERR_CLASSES; c++)
      expect_that(counts[c] == (c == ERRC_FORMAT ? 3 : c == ERRC_CORE ? 3 : 0), $sformatf(
                  "class counters%s, expected 3 format and 3 core", counts_text(counts)));
    reg_expect(REG_IRQ_STATUS, 32'h22, "IRQ_STATUS");
    expect_that(irq, "irq low with format and core classes pending and enabled");
    pop_log(records, overflow);
    foreach (records[i]) show_record(records[i]);
    expected = '{SYN_BAD_TYPE, SYN_BAD_VNET, SYN_BAD_SRC, SYN_REQ_OPCODE, SYN_SNP_NOT_PENDING,
                 SYN_GRANTACK_NONE};
    expect_that(records.size() == expected.size() && overflow == 0, $sformatf(
                "%0d log records, overflow %0d, expected %0d and 0", records.size(), overflow,
                expected.size()));
    foreach (records[i]) begin
      if (i >= expected.size()) break;
      expect_that(records[i].syndrome == expected[i] && records[i].addr == addr, $sformatf(
                  "log record %0d: %s for %s, expected %s for %s", i, records[i].syndrome.name(),
                  hex_addr(records[i].addr), expected[i].name(), hex_addr(addr)));
      if (i < 3) begin
        expect_that(records[i].src_node == (i == 2 ? 2 : HOME_NODE), $sformatf(
                    "log record %0d from node %0d", i, records[i].src_node));
        expect_that(records[i].msg_type == (i == 0 ? 7 : MSG_NACK), $sformatf(
                    "log record %0d names type %0d", i, records[i].msg_type));
      end else
        expect_that(records[i].core == 5, $sformatf("log record %0d names core %0d", i,
                                                    records[i].core));
    end
    reg_write(REG_IRQ_STATUS, 32'h22);
    reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after the clear");
    expect_that(!irq, "irq still asserted after the clear");

    // the line and the IDs still work
    for (int c = 0; c < NUM_CORES; c++) core_do(c, c % 2 ? CMD_STORE : CMD_LOAD, addr);
    wait_quiet();
    remote_do(0, CMD_LOAD, addr);
    wait_quiet();
    reg_read(REG_STATUS, data);
    expect_that(data[1:0] == 2'b11, $sformatf("STATUS %h after the dropped messages", data));
  endtask

  // register reset after a cache reset, and between a grant and its Unblock
  task automatic test_reset_apb_epoch();
    epoch_t old_epoch;
    logic [APB_DATA_W-1:0] data;
    int straddled;
    power_on();
    quiet_channels();
    reg_write(REG_BACKOFF_BASE, 32'h30);
    reg_write(REG_IRQ_ENABLE, 32'hFF);
    for (int i = 0; i < 4; i++) core_do(i, CMD_STORE, line_at(i, 30, 'hB00 + i));
    wait_quiet();

    // cache reset first, so the epoch is 1
    old_epoch = dut_epoch;
    cache_reset();
    expect_that(dut_epoch == epoch_t'(old_epoch + 1), $sformatf("epoch %0d after %0d", dut_epoch,
                                                               old_epoch));
    reg_read(REG_STATUS, data);
    expect_that(epoch_t'(data[5:4]) == dut_epoch && data[5:4] != 0, $sformatf(
                "STATUS %h after the cache reset", data));

    // register resets at growing delays after a grant
    straddled = 0;
    for (int k = 0; k < 8; k++) begin
      line_addr_t addr;
      int mark;
      int sent_mark;
      int index;
      longint unsigned grant_cycle;
      longint unsigned reset_cycle;
      addr = line_at(k % NUM_BANKS, 31, 'hB40 + k);
      mark = dut_received.size();
      sent_mark = dut_sent.size();
      core_do(k, CMD_LOAD, addr);
      index = -1;
      for (int waited = 0; waited < 2000 && index < 0; waited++) begin
        @(posedge clk);
        for (int i = mark; i < dut_received.size(); i++)
        if (dut_received[i].hdr.msg_type == MSG_DATA && dut_received[i].hdr.addr == addr) index = i;
      end
      expect_that(index >= 0, $sformatf("no Data for %s", hex_addr(addr)));
      if (index < 0) break;
      grant_cycle = dut_received_cycle[index];
      cycles(k / 2);
      reset_cycle = cycle;
      apb_rst_n <= 1'b0;
      cycles(3);
      apb_rst_n <= 1'b1;
      cycles(1);
      wait_core(k);
      wait_for_sent(MSG_UNBLOCK, addr, 1, 1000);
      index = sent_index(MSG_UNBLOCK, addr, sent_mark);
      expect_that(index >= 0, $sformatf("no Unblock for %s", hex_addr(addr)));
      if (index >= 0) begin
        $display("%s: Data at cycle %0d, register reset %0d cycles later, Unblock %0d cycles after the reset",
                 hex_addr(addr), grant_cycle, reset_cycle - grant_cycle,
                 longint'(dut_sent_cycle[index]) - longint'(reset_cycle));
        if (dut_sent_cycle[index] > reset_cycle) straddled++;
      end

      // the epoch is kept, the registers go back to their reset values
      reg_read(REG_STATUS, data);
      expect_that(data[1:0] == 2'b11 && epoch_t'(data[5:4]) == dut_epoch && data[5:4] == 2'd1,
                  $sformatf("STATUS %h after the register reset, expected epoch 1", data));
      reg_expect(REG_BACKOFF_BASE, 32'h10, "BACKOFF_BASE after the register reset");
      reg_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after the register reset");
      reg_write(REG_BACKOFF_BASE, 32'h30);
    end
    $display("register resets between a Data and its Unblock: %0d of 8", straddled);
    expect_that(straddled > 0, "no register reset fell between a grant and its Unblock");
    wait_quiet();

    // the epoch still tags the cluster's requests
    for (int i = 0; i < 4; i++) begin
      int sent_mark;
      int index;
      sent_mark = dut_sent.size();
      core_run(i, CMD_STORE, line_at(i, 32, 'hB80 + i));
      index = sent_index(MSG_GETX, line_at(i, 32, 'hB80 + i), sent_mark);
      expect_that(index >= 0 && dut_sent[index].hdr.tag.epoch == epoch_t'(1), $sformatf(
                  "GetX after the register resets with epoch %0d",
                  index >= 0 ? dut_sent[index].hdr.tag.epoch : -1));
    end
    wait_quiet();
    for (int k = 0; k < 8; k++) remote_do(0, CMD_LOAD, line_at(k % NUM_BANKS, 31, 'hB40 + k));
    wait_quiet();
  endtask

  // a request Nacked until its backoff window reaches the cap, short of escalation
  task automatic test_backoff_cap();
    localparam int BASE = 'h80;
    localparam int THRESHOLD = 12;
    localparam int SLACK = 16;
    line_addr_t addr;
    int capped;
    int retries;
    int mark;
    power_on();
    quiet_channels();
    reg_write(REG_BACKOFF_BASE, BASE);
    reg_write(REG_ESC_THRESHOLD, THRESHOLD);
    addr = line_at(2, 40, 'hC20);

    // another cluster keeps the line busy at the home for 1,200 cycles
    remote_unblock_delay = 1200;
    remote_do(1, CMD_STORE, addr);
    cycles(3 * fabric_lat + 40);
    mark = dut_sent.size();
    core_do(6, CMD_STORE, addr);
    cycles(200);
    remote_unblock_delay = 0;
    wait_core(6);
    wait_quiet();
    expect_that(last_op(6) == RSP_DATAM, $sformatf("l1_6 got %s", last_op(6).name()));

    // each retry follows its Nack within the window of that attempt
    capped = 0;
    retries = 0;
    for (int i = 0; i < dut_received.size(); i++) begin
      req_tag_t tag;
      int window;
      int next;
      if (dut_received[i].fault != 0 || dut_received[i].hdr.msg_type != MSG_NACK ||
          dut_received[i].hdr.addr != addr)
        continue;
      tag = dut_received[i].hdr.tag;
      expect_that(!tag.escalated, $sformatf("Nack of attempt %0d is escalated, threshold %0d",
                                            tag.attempt, THRESHOLD));
      window = (BASE << tag.attempt) < BACKOFF_CAP ? BASE << tag.attempt : BACKOFF_CAP;
      next = -1;
      for (int s = mark; s < dut_sent.size() && next < 0; s++)
      if (dut_sent[s].hdr.msg_type == MSG_GETX && dut_sent[s].hdr.addr == addr &&
            dut_sent[s].hdr.tag.entry == tag.entry && dut_sent[s].hdr.tag.gen == tag.gen &&
            dut_sent[s].hdr.tag.attempt == tag.attempt + 1)
        next = s;
      expect_that(next >= 0, $sformatf("no retry after the Nack of attempt %0d", tag.attempt));
      if (next < 0) continue;
      retries++;
      $display("Nack of attempt %0d at cycle %0d, window %0d, retry %0d cycles later",
               tag.attempt, dut_received_cycle[i], window,
               dut_sent_cycle[next] - dut_received_cycle[i]);
      expect_that(dut_sent_cycle[next] - dut_received_cycle[i] <= longint'(window + SLACK),
                  $sformatf("retry %0d cycles after the Nack of attempt %0d, window %0d",
                            dut_sent_cycle[next] - dut_received_cycle[i], tag.attempt, window));
      expect_that(dut_sent[next].hdr.tag.escalated == (tag.attempt + 1 >= THRESHOLD), $sformatf(
                  "retry with attempt %0d has escalated %b, threshold %0d", tag.attempt + 1,
                  dut_sent[next].hdr.tag.escalated, THRESHOLD));
      if (int'(tag.attempt) + 1 < THRESHOLD && (BASE << tag.attempt) >= BACKOFF_CAP) capped++;
    end
    $display("retries %0d, of them after a Nack with the window at its cap %0d", retries, capped);
    expect_that(capped > 0, "no request was Nacked with its window at the cap");
    remote_do(0, CMD_LOAD, addr);
    wait_quiet();
  endtask

  // power-on reset of the whole chip in mid-traffic, with the fabric models reset too
  task automatic test_reset_power();
    logic [APB_DATA_W-1:0] data;
    ops = 150;
    remote_ops = 60;
    build_pool(pool_size, pool_conflict);
    power_on();
    for (int round = 0; round < 4; round++) begin
      int open_requests;
      int open_grants;
      int resets;
      for (int c = 0; c < NUM_CORES; c++) l1_ops_left[c] = ops;
      for (int r = 0; r < NUM_REMOTE; r++) rc_ops_left[r] = remote_ops;
      l1_mode = MODE_RANDOM;
      rc_mode = MODE_RANDOM;
      if (round > 0) begin
        // cache resets alone first, so the power-on reset has an epoch to clear
        for (int r = 0; r < round; r++) begin
          cycles(200);
          cache_reset();
        end
        expect_that(dut_epoch == epoch_t'(round), $sformatf("epoch %0d after %0d cache resets",
                                                            dut_epoch, round));
      end
      cycles(150 + rnd(250));
      open_requests = 0;
      for (int c = 0; c < NUM_CORES; c++) open_requests += l1_busy[c];
      $display("round %0d: power-on reset at cycle %0d, epoch %0d, %0d L1 requests open, home busy lines %0d, fabric messages in flight %0d",
               round, cycle, dut_epoch, open_requests, home_busy_lines, fabric_pending());

      resets = count_sent(MSG_CLRESET, '0, 1);
      chip_power_reset(8);
      expect_that(dut_epoch == 0, $sformatf("ClusterReset with epoch %0d after a power-on reset",
                                            dut_epoch));
      reg_read(REG_STATUS, data);
      expect_that(data[1:0] == 2'b11 && data[5:4] == 2'd0, $sformatf(
                  "STATUS %h after the power-on reset", data));

      // traffic runs again on the same pool
      for (int c = 0; c < NUM_CORES; c++) l1_ops_left[c] = ops / 2;
      for (int r = 0; r < NUM_REMOTE; r++) rc_ops_left[r] = remote_ops / 2;
      l1_mode = MODE_RANDOM;
      rc_mode = MODE_RANDOM;
      cycles(400);
      l1_mode = MODE_DIRECTED;
      rc_mode = MODE_DIRECTED;
      wait_quiet();
      expect_that(count_sent(MSG_CLRESET, '0, 1) > resets, "no ClusterReset after the power-on reset");
    end
    expect_only_classes(1 << ERRC_STALE);
    read_back_pool();
  endtask

  // a forward for a line whose eviction snoop waits for the L1's answer
  task automatic test_fwd_eviction();
    line_addr_t addr;
    longint unsigned snooped;
    int mark;
    int index;
    power_on();
    quiet_channels();
    addr = line_at(1, 20, 'hD00);
    core_run(2, CMD_STORE, addr);
    wait_quiet();
    expect_that(get_state(2, addr) == CL_M, $sformatf("l1_2 holds %s in %s", hex_addr(addr),
                                                       get_state(2, addr).name()));

    // fill the set until the line is chosen as a victim
    srsp_hold[2] = 1;
    snooped = 0;
    for (int i = 0; i < 2 * NUM_WAYS && snooped == 0; i++) begin
      core_do(i % 2 ? 5 : 6, CMD_LOAD, line_at(1, 20, 'hD10 + i));
      for (int waited = 0; waited < 60 && snooped == 0; waited++) begin
        @(posedge clk);
        if (get_state(2, addr) == CL_I) snooped = cycle;
      end
    end
    expect_that(snooped != 0, $sformatf("%s was never evicted", hex_addr(addr)));

    // another cluster asks for it while the SnpAckData is held
    mark = dut_received.size();
    remote_do(0, CMD_STORE, addr);
    index = -1;
    for (int waited = 0; waited < 300 && index < 0; waited++) begin
      @(posedge clk);
      for (int i = mark; i < dut_received.size(); i++)
      if (dut_received[i].hdr.msg_type == MSG_FWDGETX && dut_received[i].hdr.addr == addr) index = i;
    end
    cycles(20);
    $display("SnpInv for %s taken at cycle %0d, FwdGetX taken %0d cycles later, answer released %0d cycles later",
             hex_addr(addr), snooped, index >= 0 ? dut_received_cycle[index] - snooped : -1,
             cycle - snooped);
    expect_that(index >= 0, $sformatf("no FwdGetX for %s while its eviction snoop was open",
                                      hex_addr(addr)));
    srsp_hold[2] = 0;
    wait_quiet();

    // the remote store saw the core's data, and the cluster gave the line up
    expect_that(get_state(NUM_CORES, addr) == CL_M, $sformatf("cluster1 holds %s in %s",
                hex_addr(addr), get_state(NUM_CORES, addr).name()));
    for (int c = 0; c < NUM_CORES; c++)
      expect_that(get_state(c, addr) == CL_I, $sformatf("l1_%0d still holds %s", c, hex_addr(addr)));
    core_run(2, CMD_LOAD, addr);
    wait_quiet();
    remote_do(1, CMD_LOAD, addr);
    wait_quiet();
  endtask

  // Power-on reset of the whole chip: the cluster, the L1s and the fabric models lose their
  // state. The reset lasts 8 cycles and up to spread more.
  task automatic chip_power_reset(int spread);
    por_n <= 1'b0;
    model_por_n <= 1'b0;
    rst_n <= 1'b0;
    dut_was_reset = 1;
    cluster_acked = 0;
    cycles(1);
    l1_mode = MODE_DIRECTED;
    rc_mode = MODE_DIRECTED;
    for (int c = 0; c < NUM_CORES; c++) begin
      l1_cmd[c].delete();
      srsp_hold[c] = 0;
    end
    for (int r = 0; r < NUM_REMOTE; r++) rc_cmd[r].delete();
    shadow_power_off();
    cycles(8 + rnd(spread));
    por_n <= 1'b1;
    model_por_n <= 1'b1;
    rst_n <= 1'b1;
    wait_open();
  endtask

  task automatic por_alone();
    por_n <= 1'b0;
    cycles(4);
    por_n <= 1'b1;
    cycles(1);
  endtask

  task automatic expect_epoch(epoch_t epoch, string when);
    logic [APB_DATA_W-1:0] data;
    reg_read(REG_STATUS, data);
    expect_that(data[1:0] == 2'b11 && epoch_t'(data[5:4]) == epoch, $sformatf(
                "STATUS %h %s, expected epoch %0d", data, when, epoch));
  endtask

  // the core's answer is held, so the snoop stays open until the test lets it go
  task automatic open_snoop(int owner, int reader, line_addr_t addr, bit exclusive);
    longint unsigned mark;
    int index;
    seen_kind_e kind;
    core_run(owner, CMD_STORE, addr);
    wait_quiet();
    kind = exclusive ? SEEN_SNOOP_INV : SEEN_SNOOP_SHARED;
    srsp_hold[owner] = 1;
    mark = cycle;
    core_do(reader, exclusive ? CMD_STORE : CMD_LOAD, addr);
    index = -1;
    for (int waited = 0; waited < 400 && index < 0; waited++) begin
      @(posedge clk);
      index = seen_index(kind, owner, addr, mark);
    end
    expect_that(index >= 0, $sformatf("no %s for %s reached l1_%0d", kind.name(), hex_addr(addr),
                                      owner));
    cycles(4);
  endtask

  task automatic expect_snoop_open(int owner, line_addr_t addr, longint unsigned from);
    expect_that(seen_index(SEEN_SNPACK, owner, addr, from) < 0 &&
                    seen_index(SEEN_SNPACKDATA, owner, addr, from) < 0, $sformatf(
                "l1_%0d answered the snoop of %s before the reset", owner, hex_addr(addr)));
  endtask

  task automatic expect_snoop_result(int owner, int reader, line_addr_t addr, bit exclusive);
    expect_that(last_op(reader) == (exclusive ? RSP_DATAM : RSP_DATAS), $sformatf(
                "l1_%0d got %s for %s", reader, last_op(reader).name(), hex_addr(addr)));
    expect_that(get_state(owner, addr) == (exclusive ? CL_I : CL_S), $sformatf(
                "l1_%0d holds %s in %s", owner, hex_addr(addr), get_state(owner, addr).name()));
  endtask

  // register reset while a core holds its answer to a tracker snoop
  task automatic test_reset_apb_snoop();
    int counts[NUM_ERR_CLASSES];
    int resets;
    epoch_t epoch;
    power_on();
    quiet_channels();
    port_watch = 1;
    resets = count_sent(MSG_CLRESET, '0, 1);
    epoch = dut_epoch;
    for (int round = 0; round < 4; round++) begin
      line_addr_t addr;
      longint unsigned reset_cycle;
      bit exclusive;
      addr = line_at(round, 60, 'hD40 + round);
      exclusive = round % 2 == 1;

      // registers away from their reset values, and one error counted and logged
      reg_write(REG_BACKOFF_BASE, 32'h30);
      reg_write(REG_ESC_THRESHOLD, 32'h6);
      reg_write(REG_IRQ_ENABLE, 32'hFF);
      fabric_inject(stale_nack(addr, dut_epoch + 1));
      cycles(40);
      read_counters(counts);
      expect_that(counts[ERRC_STALE] == 1, $sformatf("stale Nack counted%s", counts_text(counts)));
      reg_expect(REG_IRQ_STATUS, 32'h1 << ERRC_STALE, "IRQ_STATUS before the register reset");
      reg_expect(REG_LOG_STATUS, 32'h1, "LOG_STATUS before the register reset");
      expect_that(irq, "irq low with the stale class pending and enabled");
      reg_write(REG_CTRL, 32'h0);

      open_snoop(2, 5, addr, exclusive);
      reset_cycle = cycle;
      apb_rst_n <= 1'b0;
      cycles(3 + round);
      apb_rst_n <= 1'b1;
      cycles(1);
      expect_snoop_open(2, addr, reset_cycle - 4);
      $display("%s: register reset at cycle %0d with the snoop of l1_2 open", hex_addr(addr),
               reset_cycle);
      srsp_hold[2] = 0;
      wait_core(5);
      wait_quiet();
      expect_snoop_result(2, 5, addr, exclusive);

      reg_expect(REG_BACKOFF_BASE, 32'h10, "BACKOFF_BASE after the register reset");
      reg_expect(REG_ESC_THRESHOLD, 32'h4, "ESC_THRESHOLD after the register reset");
      reg_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after the register reset");
      reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after the register reset");
      reg_expect(REG_CTRL, 32'h1, "CTRL after the register reset");
      reg_expect(REG_LOG_STATUS, 32'h0, "LOG_STATUS after the register reset");
      expect_only_classes('0);
      expect_epoch(epoch, "after the register reset");
      expect_that(!irq, "irq asserted after the register reset");
    end
    expect_that(count_sent(MSG_CLRESET, '0, 1) == resets, "a register reset sent a ClusterReset");
    for (int round = 0; round < 4; round++) remote_do(0, CMD_LOAD, line_at(round, 60, 'hD40 + round));
    wait_quiet();
  endtask

  // Copies of a forward that the cluster has answered reach it between a fill's Data and its
  // Unblock. The Data is held in the fabric so that each copy can be timed against it.
  task automatic test_fwd_before_unblock();
    localparam int ROUNDS = 8;
    int landed;
    int counts[NUM_ERR_CLASSES];
    log_record_t records[$];
    int overflow;
    quiet_channels();
    fabric_jitter = 0;
    power_on();
    landed = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      line_addr_t addr;
      msg_type_e old_type;
      int old_index;
      int answers;
      int data_sent;
      int sent_mark;
      int data_index;
      int copy_index;
      int unblock_index;
      tb_msg_t data;
      tb_msg_t copy;
      addr = line_at(round % NUM_BANKS, 61, 'hD80 + round);
      old_type = round % 2 ? MSG_INV : MSG_FWDGETS;

      // the cluster answers a FwdGetS and an Inv, and cluster 1 keeps the line in M
      core_run(0, CMD_LOAD, addr);
      remote_run(0, CMD_LOAD, addr);
      remote_run(0, CMD_STORE, addr);
      wait_quiet();
      old_index = last_received(old_type, addr);
      expect_that(old_index >= 0, $sformatf("no %s for %s", old_type.name(), hex_addr(addr)));
      if (old_index < 0) break;

      // the next fill comes from cluster 1
      answers = count_sent(MSG_SHACK, addr, 0) + count_sent(MSG_SHWB, addr, 0) + count_sent(
          MSG_NACKSD, addr, 0) + count_sent(MSG_INVACK, addr, 0) + count_sent(MSG_FWDACK, addr, 0);
      data_sent = count_sent(MSG_DATA, addr, 0);
      sent_mark = dut_sent.size();
      hold_message(MSG_DATA, 1, addr, 0, 40, 1);
      core_do(1, CMD_LOAD, addr);
      wait_held(MSG_DATA, 1, addr, 400, data);
      if (errors > 0) break;
      copy = dut_received[old_index];
      copy.fault = 3;
      copy.due = data.due + 1 + round;
      bag[DUT_NODE][VNET_FWD].push_back(copy);
      wait_core(1);
      wait_quiet();

      data_index = last_received(MSG_DATA, addr);
      copy_index = -1;
      for (int i = dut_received.size() - 1; i >= 0 && copy_index < 0; i--)
      if (dut_received[i].fault == 3 && dut_received[i].hdr.addr == addr) copy_index = i;
      unblock_index = sent_index(MSG_UNBLOCK, addr, sent_mark);
      expect_that(data_index >= 0 && copy_index >= 0 && unblock_index >= 0, $sformatf(
                  "%s: Data %0d, copy %0d, Unblock %0d", hex_addr(addr), data_index, copy_index,
                  unblock_index));
      if (errors > 0) break;
      $display("%s: copy of %s taken %0d cycles after the Data, Unblock sent %0d cycles after it",
               hex_addr(addr), old_type.name(),
               longint'(dut_received_cycle[copy_index]) - longint'(dut_received_cycle[data_index]),
               longint'(dut_sent_cycle[unblock_index]) - longint'(dut_received_cycle[data_index]));
      if (dut_received_cycle[copy_index] > dut_received_cycle[data_index] &&
          dut_received_cycle[copy_index] < dut_sent_cycle[unblock_index])
        landed++;

      // the copy is dropped unanswered and the fill completes
      expect_that(count_sent(MSG_SHACK, addr, 0) + count_sent(MSG_SHWB, addr, 0) + count_sent(
                  MSG_NACKSD, addr, 0) + count_sent(MSG_INVACK, addr, 0) + count_sent(
                  MSG_FWDACK, addr, 0) == answers, $sformatf(
                  "the copy of an old %s for %s was answered", old_type.name(), hex_addr(addr)));
      expect_that(count_sent(MSG_DATA, addr, 0) == data_sent, $sformatf(
                  "the cluster sent Data for %s after the copy", hex_addr(addr)));
      expect_that(last_op(1) == RSP_DATAS, $sformatf("l1_1 got %s for %s", last_op(1).name(),
                                                     hex_addr(addr)));
      read_counters(counts);
      expect_that(counts[ERRC_REPLAY] == round + 1, $sformatf(
                  "counters%s after %0d copies", counts_text(counts), round + 1));
      core_run(2, CMD_STORE, addr);
      remote_run(1, CMD_LOAD, addr);
    end
    $display("copies taken between a Data and its Unblock: %0d of %0d", landed, ROUNDS);
    expect_that(landed > 0, "no copy reached the cluster between a Data and its Unblock");

    // a number behind the oldest unanswered one may be logged as out of the window or as seen
    expect_only_classes(1 << ERRC_REPLAY);
    pop_log(records, overflow);
    expect_that(records.size() == ROUNDS && overflow == 0, $sformatf(
                "%0d log records, overflow %0d, for %0d copies", records.size(), overflow, ROUNDS));
    foreach (records[i])
      expect_that(records[i].syndrome inside {SYN_SEQ_WINDOW, SYN_SEQ_REPLAY}, $sformatf(
                  "log record %0d: %s for %s", i, records[i].syndrome.name(),
                  hex_addr(records[i].addr)));
  endtask

  // power-on reset alone at epoch 0, then of the whole chip, each with a tracker snoop open
  task automatic test_reset_power_snoop();
    line_addr_t addr;
    int resets;
    longint unsigned reset_cycle;
    power_on();
    quiet_channels();
    port_watch = 1;

    // alone it clears only the epoch, which is 0, so the snoop completes
    addr = line_at(1, 62, 'hDC0);
    resets = count_sent(MSG_CLRESET, '0, 1);
    open_snoop(3, 6, addr, 0);
    reset_cycle = cycle;
    por_alone();
    expect_snoop_open(3, addr, reset_cycle - 4);
    srsp_hold[3] = 0;
    wait_core(6);
    wait_quiet();
    expect_snoop_result(3, 6, addr, 0);
    expect_that(count_sent(MSG_CLRESET, '0, 1) == resets, "power-on reset alone sent a ClusterReset");
    expect_epoch(0, "after the power-on reset alone");
    expect_only_classes('0);

    // the whole chip, from epoch 1
    cache_reset();
    expect_that(dut_epoch == 1, $sformatf("epoch %0d after a cache reset", dut_epoch));
    for (int round = 0; round < 2; round++) begin
      bit exclusive;
      exclusive = round == 1;
      addr = line_at(2 + round, 62, 'hDC1 + round);
      resets = count_sent(MSG_CLRESET, '0, 1);
      open_snoop(3, 6, addr, exclusive);
      reset_cycle = cycle;
      expect_snoop_open(3, addr, reset_cycle - 4);
      chip_power_reset(4);
      $display("%s: power-on reset at cycle %0d with the snoop of l1_3 open", hex_addr(addr),
               reset_cycle);
      expect_that(dut_epoch == 0, $sformatf("ClusterReset with epoch %0d after a power-on reset",
                                            dut_epoch));
      expect_that(count_sent(MSG_CLRESET, '0, 1) > resets, "no ClusterReset after the power-on reset");
      expect_epoch(0, "after the power-on reset");

      // the line starts again from the home's memory
      core_run(6, exclusive ? CMD_STORE : CMD_LOAD, addr);
      expect_that(last_op(6) == (exclusive ? RSP_DATAM : RSP_DATAE), $sformatf(
                  "l1_6 got %s for %s after the power-on reset", last_op(6).name(), hex_addr(addr)));
      core_run(3, CMD_LOAD, addr);
      remote_run(0, CMD_LOAD, addr);
      wait_quiet();
      cache_reset();
    end
    expect_only_classes('0);
  endtask

  // a dirty victim's PutM is sent, with its WbAck held in the fabric for hold cycles
  task automatic evict_held(line_addr_t addr, int bank, int set, int core, int hold);
    int filler;
    int putms;
    int wbacks;
    core_run(core, CMD_STORE, addr);
    core_run(core, CMD_EVICT, addr);
    wait_quiet();
    putms = count_sent(MSG_PUTM, addr, 0);
    wbacks = received_for(MSG_WBACK, addr);
    if (hold > 0) hold_message(MSG_WBACK, HOME_NODE, addr, 0, hold, 1);
    filler = 0;
    while (count_sent(MSG_PUTM, addr, 0) == putms && filler < 3 * NUM_WAYS) begin
      core_run((core + 1 + filler) % NUM_CORES, CMD_LOAD, line_at(bank, set, 'h900 + filler));
      cycles(10);
      filler++;
    end
    expect_that(count_sent(MSG_PUTM, addr, 0) == putms + 1, $sformatf(
                "%s was not written back", hex_addr(addr)));
    if (hold > 0)
      expect_that(received_for(MSG_WBACK, addr) == wbacks, $sformatf(
                  "WbAck for %s taken while held", hex_addr(addr)));
  endtask

  // power-on reset alone at epoch 0, then of the whole chip, each with a PutM awaiting WbAck
  task automatic test_reset_power_writeback();
    line_addr_t addr;
    int resets;
    power_on();
    quiet_channels();

    // alone it clears only the epoch, which is 0, so the WbAck still frees the entry
    addr = line_at(2, 63, 'hE00);
    resets = count_sent(MSG_CLRESET, '0, 1);
    evict_held(addr, 2, 63, 1, 300);
    $display("%s: power-on reset alone at cycle %0d with its PutM awaiting WbAck", hex_addr(addr),
             cycle);
    por_alone();
    wait_received(MSG_WBACK, addr, 600);
    wait_quiet();
    expect_home_memory(addr, 0);
    expect_that(count_sent(MSG_CLRESET, '0, 1) == resets, "power-on reset alone sent a ClusterReset");
    expect_epoch(0, "after the power-on reset alone");
    expect_only_classes('0);
    core_run(4, CMD_LOAD, addr);
    remote_run(0, CMD_LOAD, addr);
    wait_quiet();

    // the whole chip, from epoch 1, with the WbAck held past the reset
    cache_reset();
    expect_that(dut_epoch == 1, $sformatf("epoch %0d after a cache reset", dut_epoch));
    addr = line_at(3, 63, 'hE01);
    resets = count_sent(MSG_CLRESET, '0, 1);
    evict_held(addr, 3, 63, 2, HOLD_FOREVER);
    $display("%s: power-on reset of the chip at cycle %0d with its PutM awaiting WbAck",
             hex_addr(addr), cycle);
    chip_power_reset(4);
    expect_that(dut_epoch == 0, $sformatf("ClusterReset with epoch %0d after a power-on reset",
                                          dut_epoch));
    expect_that(count_sent(MSG_CLRESET, '0, 1) > resets, "no ClusterReset after the power-on reset");
    expect_epoch(0, "after the power-on reset");

    // the buffer entry is free again: the line is written back and acknowledged once more
    evict_held(addr, 3, 63, 2, 0);
    wait_received(MSG_WBACK, addr, 600);
    wait_quiet();
    expect_home_memory(addr, 0);
    remote_run(1, CMD_LOAD, addr);
    wait_quiet();
    expect_only_classes('0);
  endtask

  // registers that apb_rst_n returns to their reset values
  task automatic expect_registers_reset(logic [APB_DATA_W-1:0] backoff_base);
    logic [APB_ADDR_W-1:0] addrs[7];
    logic [APB_DATA_W-1:0] values[7];
    addrs = '{
        REG_BACKOFF_BASE,
        REG_ESC_THRESHOLD,
        REG_CTRL,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_LOG_STATUS,
        REG_LOG_DATA0
    };
    values = '{backoff_base, 32'h4, 32'h1, 32'h0, 32'h0, 32'h0, 32'h0};
    foreach (addrs[i])
      reg_expect(addrs[i], values[i], $sformatf("register %h after the register reset", addrs[i]));
    expect_only_classes('0);
    expect_that(!irq, "irq asserted after the register reset");
  endtask

  // A PutM awaits the WbAck that the home holds back while apb_rst_n falls. Round 0 lets the
  // WbAck go during the reset and reads a counter in the first cycle after it. Round 1 writes
  // BACKOFF_BASE in that cycle and lets the WbAck go only then.
  task automatic test_reset_apb_writeback();
    localparam int RESET_CYCLES = 32;
    line_addr_t victims[$];
    int resets;
    epoch_t epoch;
    power_on();
    quiet_channels();
    resets = count_sent(MSG_CLRESET, '0, 1);
    epoch = dut_epoch;
    for (int round = 0; round < 2; round++) begin
      line_addr_t addr;
      bit write;
      int wbacks;
      int mark;
      int wback_at;
      int gets_at;
      longint unsigned fall;
      longint unsigned rise;
      int waited;
      bit ready;
      bit error;
      logic [APB_DATA_W-1:0] data;
      addr  = line_at(round + 1, 70, 'hB40 + round);
      write = round == 1;
      victims.push_back(addr);

      // one stale Nack counted and logged, registers off their reset values
      fabric_inject(stale_nack(addr, dut_epoch + 2));
      reg_write(REG_IRQ_ENABLE, 32'h1 << ERRC_STALE);
      reg_write(REG_BACKOFF_BASE, 32'h48);
      reg_write(REG_ESC_THRESHOLD, 32'h9);
      reg_expect(REG_CNT + APB_ADDR_W'(4 * ERRC_STALE), 32'h1, "stale count before the reset");
      reg_expect(REG_LOG_STATUS, 32'h1, "LOG_STATUS before the reset");
      reg_write(REG_CTRL, 32'h0);
      expect_that(irq, "irq low with the stale class pending and enabled");

      // the PutM writes memory at the home, and a read of the line waits for its WbAck
      home_hold_wback = 1;
      wbacks = received_for(MSG_WBACK, addr);
      evict_held(addr, round + 1, 70, 3, 0);
      expect_home_memory(addr, 0);
      mark = dut_sent.size();
      core_do(6, CMD_LOAD, addr);
      cycles(60);
      expect_that(sent_index(MSG_GETS, addr, mark) < 0, $sformatf(
                  "GetS for %s sent while its PutM awaits WbAck", hex_addr(addr)));

      apb_rst_n <= 1'b0;
      fall = cycle;
      cycles(2);
      expect_that(received_for(MSG_WBACK, addr) == wbacks, $sformatf(
                  "WbAck for %s taken while the home holds it", hex_addr(addr)));
      if (!write) home_hold_wback = 0;
      cycles(RESET_CYCLES - 2);
      rise = cycle;
      $display("%s: register reset from cycle %0d to %0d with its PutM awaiting WbAck",
               hex_addr(addr), fall, rise);

      // the setup phase is the first cycle with apb_rst_n high
      apb_release = 0;
      apb_rst_n <= 1'b1;
      apb_psel <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite <= write;
      apb_paddr <= write ? REG_BACKOFF_BASE : REG_CNT + APB_ADDR_W'(4 * ERRC_STALE);
      apb_pwdata <= 32'h24;
      @(posedge clk);
      apb_penable <= 1'b1;
      apb_complete(1, waited, ready, data, error);
      expect_that(ready && !error && (write || data == '0), $sformatf(
                  "%s in the first cycle after the register reset: PREADY %b PSLVERR %b data %h",
                  write ? "BACKOFF_BASE write" : "stale count read",
                  ready,
                  error,
                  data
                  ));

      if (write) begin
        expect_that(received_for(MSG_WBACK, addr) == wbacks, $sformatf(
                    "WbAck for %s taken while the home holds it", hex_addr(addr)));
        home_hold_wback = 0;
      end
      wait_received(MSG_WBACK, addr, 200);
      wait_core(6);
      wback_at = received_cycle(MSG_WBACK, addr);
      gets_at  = sent_cycle(MSG_GETS, addr, mark);
      if (!write)
        expect_that(wback_at > int'(fall) && wback_at <= int'(rise), $sformatf(
                    "WbAck for %s taken at cycle %0d, outside the register reset", hex_addr(addr),
                    wback_at));
      expect_that(received_for(MSG_WBACK, addr) == wbacks + 1, $sformatf(
                  "%0d WbAcks for %s", received_for(MSG_WBACK, addr) - wbacks, hex_addr(addr)));
      expect_that(gets_at > wback_at, $sformatf(
                  "GetS for %s at cycle %0d, its WbAck at %0d", hex_addr(addr), gets_at, wback_at));
      expect_that(last_op(6) == RSP_DATAE, $sformatf(
                  "l1_6 got %s for %s", last_op(6).name(), hex_addr(addr)));
      $display("%s: WbAck taken at cycle %0d, the waiting GetS sent at %0d", hex_addr(addr),
               wback_at, gets_at);
      expect_registers_reset(write ? 32'h24 : 32'h10);
      expect_epoch(epoch, "after the register reset");
    end
    expect_that(count_sent(MSG_CLRESET, '0, 1) == resets, "a register reset sent a ClusterReset");
    foreach (victims[i]) remote_do(1, CMD_LOAD, victims[i]);
    wait_quiet();
  endtask

  function automatic int attempt_key(req_tag_t tag);
    return int'({tag.entry, tag.gen, tag.attempt});
  endfunction

  function automatic bit cores_idle();
    for (int c = 0; c < NUM_CORES; c++) if (!l1_idle(c)) return 0;
    return 1;
  endfunction

  // Each core stores to eight lines that the remote clusters keep busy at the home, so all
  // 64 RAC entries are Nacked over and over. With BACKOFF_BASE at 0x80 the window is at its
  // cap of 256 cycles from attempt 1. ESC_THRESHOLD 15 keeps it there for every retry up to
  // attempt 14, and the home never Nacks attempt 15.
  task automatic test_capped_window();
    localparam int BASE = 'h80;
    localparam int THRESHOLD = 15;
    localparam int ROUNDS = 6;
    localparam int LINES = 64;
    localparam int HOLD = 3000;
    localparam int SLACK = 16;
    localparam int MIN_DRAWS = 4000;
    line_addr_t lines[LINES];
    line_addr_t all_lines[$];
    int watched[LINES];
    longint unsigned freed[LINES];
    int retry_of[int];
    int flight;
    int draws;
    int shortest;
    int longest;
    real miss;
    power_on();
    quiet_channels();
    reg_write(REG_BACKOFF_BASE, BASE);
    reg_write(REG_ESC_THRESHOLD, THRESHOLD);
    flight = fabric_lat + fabric_jitter + 2;
    draws = 0;
    shortest = BACKOFF_CAP;
    longest = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      int sent_mark;
      int received_mark;
      longint unsigned start;
      int nacks;
      int waited;
      watch_lines.delete();
      watch_poison.delete();
      watch_owner.delete();
      watch_value_ok.delete();
      watch_value.delete();
      for (int i = 0; i < LINES; i++) begin
        lines[i] = line_at(i % NUM_BANKS, 100 + i / NUM_BANKS, 'hA00 + round);
        watched[i] = watch(lines[i]);
        freed[i] = 0;
        all_lines.push_back(lines[i]);
      end

      // the remote clusters take every line and hold back their Unblocks
      remote_unblock_delay = HOLD;
      for (int i = 0; i < LINES; i++) remote_do(i % NUM_REMOTE, CMD_STORE, lines[i]);
      wait_remotes(LINES * flight);
      sent_mark = dut_sent.size();
      received_mark = dut_received.size();
      start = cycle;
      for (int i = 0; i < LINES; i++) core_do(i * NUM_CORES / LINES, CMD_STORE, lines[i]);

      // a line is free once the home has its remote Unblock and names that cluster owner
      waited = 0;
      while (!cores_idle() && waited < 2 * HOLD) begin
        @(posedge clk);
        waited++;
        for (int i = 0; i < LINES; i++)
        if (freed[i] == 0 && watch_owner[watched[i]] == 1 + i % NUM_REMOTE) freed[i] = cycle;
      end
      wait_cores();

      // each Nack against the retry it drew, matched by entry, generation and attempt
      retry_of.delete();
      for (int s = sent_mark; s < dut_sent.size(); s++)
      if (dut_sent[s].vnet == VNET_REQ) retry_of[attempt_key(dut_sent[s].hdr.tag)] = s;
      nacks = 0;
      for (int r = received_mark; r < dut_received.size(); r++) begin
        req_tag_t tag;
        int attempt;
        int window;
        int delay;
        int retry;
        if (dut_received[r].fault != 0 || dut_received[r].hdr.msg_type != MSG_NACK) continue;
        nacks++;
        tag = dut_received[r].hdr.tag;
        attempt = int'(tag.attempt);
        window = (BASE << attempt) < BACKOFF_CAP ? BASE << attempt : BACKOFF_CAP;
        tag.attempt = tag.attempt + 1;
        if (!retry_of.exists(attempt_key(tag))) begin
          fail(test_name, $sformatf("no retry after the Nack of attempt %0d of entry %0d for %s",
                                    attempt, tag.entry, hex_addr(dut_received[r].hdr.addr)));
          continue;
        end
        retry = retry_of[attempt_key(tag)];
        delay = int'(dut_sent_cycle[retry] - dut_received_cycle[r]);
        expect_that(delay <= window + SLACK, $sformatf(
                    "retry %0d cycles after the Nack of attempt %0d of entry %0d, window %0d",
                    delay, attempt, tag.entry, window));
        expect_that(dut_sent[retry].hdr.tag.escalated == (attempt + 1 >= THRESHOLD), $sformatf(
                    "retry with attempt %0d has escalated %b, threshold %0d", attempt + 1,
                    dut_sent[retry].hdr.tag.escalated, THRESHOLD));
        if (window == BACKOFF_CAP && attempt + 1 < THRESHOLD) begin
          draws++;
          if (delay < shortest) shortest = delay;
          if (delay > longest) longest = delay;
        end
      end

      // once its line is free, a request is served at its next retry at the latest
      for (int i = 0; i < LINES; i++) begin
        int data_at;
        data_at = received_cycle(MSG_DATA, lines[i]);
        expect_that(freed[i] != 0, $sformatf("the home never freed %s", hex_addr(lines[i])));
        expect_that(data_at > int'(start) && longint'(data_at) <= freed[i] + BACKOFF_CAP +
                        SLACK + 4 * flight, $sformatf(
                    "Data for %s at cycle %0d, the line free at the home from %0d", hex_addr(
                        lines[i]), data_at, freed[i]));
      end
      $display("round %0d: %0d Nacks, %0d draws from the capped window so far", round, nacks, draws
               );
    end
    remote_unblock_delay = 0;
    wait_quiet();

    // With every draw uniform over the 256 delays of the window, the chance that none is
    // the top one is (255/256)^draws, under 2e-7 for 4,000 draws.
    miss = (255.0 / 256.0) ** draws;
    $display("%0d draws from the capped window, retries %0d to %0d cycles after their Nacks", draws,
             shortest, longest);
    $display("chance that no draw was the top delay of the window: %g", miss);
    expect_that(draws >= MIN_DRAWS, $sformatf("%0d draws from the capped window, fewer than %0d",
                                              draws, MIN_DRAWS));
    expect_that(longest > BASE + SLACK, $sformatf(
                "longest retry %0d cycles after its Nack, so the window never passed the base",
                longest));
    foreach (all_lines[i]) remote_do(i % NUM_REMOTE, CMD_LOAD, all_lines[i]);
    wait_quiet();
  endtask

  // a power-on reset of the whole chip clears the home memory back to its initial lines
  function automatic void shadow_power_off();
    latest.delete();
    lost.delete();
    reset_poisoned.delete();
  endfunction

  `include "dv/tb/bd_tb_tests_ports.svh"

  bit test_started;
  bit test_claimed;

  initial begin
    string name;
    int value;
    if ($value$plusargs("test=%s", name)) test_name = name;
    if ($value$plusargs("seed=%d", value)) seed = value;
    else seed = $urandom;
    if ($value$plusargs("fabric_lat=%d", value)) fabric_lat = value;
    if ($value$plusargs("fabric_jitter=%d", value)) fabric_jitter = value;
    if ($value$plusargs("round_trip=%d", value)) round_trip = value;
    if ($value$plusargs("faults=%d", value)) fault_pct = value;
    if ($value$plusargs("req_bound=%d", value)) req_bound = value;
    if ($value$plusargs("budget=%d", value)) cycle_budget = value;
    if ($value$plusargs("ops=%d", value)) ops = value;
    if ($value$plusargs("remote_ops=%d", value)) remote_ops = value;
    if ($value$plusargs("pool=%d", value)) pool_size = value;
    if ($value$plusargs("conflict=%d", value)) pool_conflict = value;
    trace = $test$plusargs("trace");
    rng_seed(seed);
    $display("test %s seed %0d", test_name, seed);

    test_started = 1'b1;

    @(posedge clk);
    if (!test_claimed) begin
      fail("tb", $sformatf("no test named '%s'", test_name));
      $finish;
    end
  end

  task automatic finish_test();
    wait_quiet();
    if (!(test_name inside {"faults", "grant_none", "dat_burst", "reset_ports", "reset_cache", "ecc", "review_d", "case_replayed_forward",
                             "case_model_reset_upgrade_granted", "case_model_reset_forward_target",
                             "case_model_reset_stale_request", "case_model_reset_late_owner_store",
                             "remote_stale_data", "remote_corrupt_data", "log_core",
                             "reset_power", "fwd_before_unblock"}))
      expect_no_errors_logged();
    $display("home: %0d Nacks, %0d stale PutM, %0d messages dropped, %0d lines poisoned by resets",
             home_nacks, home_stale_putm, home_dropped, home_reset_poisoned);
    $display("loads checked %0d, stores %0d, responses %0d, write-backs %0d, max latency %0d",
             loads_checked, store_count, responses_delivered, wback_delivered, max_req_latency);
    if (errors == 0) $display("TEST PASSED: %s seed %0d, %0d cycles", test_name, seed, cycle);
    else $display("TEST FAILED: %s seed %0d, %0d errors", test_name, seed, errors);
    $finish;
  endtask

  // Each test runs from an initial block of its own, so that a compiled model
  // holds one function per test rather than one for the whole list.
`define BD_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_claimed = 1'b1; \
      CALL; \
      finish_test(); \
    end \
  end

  `BD_TEST("hit_latency", test_hit_latency())
  `BD_TEST("read_miss", test_read_miss())
  `BD_TEST("random_read", test_random(0))
  `BD_TEST("random_mixed", test_random(30))
  `BD_TEST("reduced_smoke", test_reduced_smoke())
  `BD_TEST("fwd_dropped", test_fwd_dropped())
  `BD_TEST("fwd_wb_race", test_fwd_wb_race())
  `BD_TEST("victim_upg", test_victim_upg())
  `BD_TEST("nack8", test_nack8())
  `BD_TEST("grant_none", test_grant_none())
  `BD_TEST("remote_bw", test_remote_bw(0))
  `BD_TEST("remote_bw_reorder", test_remote_bw(1))
  `BD_TEST("remote_latency", test_remote_latency())
  `BD_TEST("faults", test_faults())
  `BD_TEST("dat_burst", test_dat_burst())
  `BD_TEST("reset_cache", test_reset_cache())
  `BD_TEST("reset_apb", test_reset_apb())
  `BD_TEST("reset_ports", test_reset_ports())
  `BD_TEST("ecc", test_ecc())
  `BD_TEST("review_a", test_review_a())
  `BD_TEST("review_b", test_review_b())
  `BD_TEST("review_c", test_review_c())
  `BD_TEST("review_d", test_review_d())
  `BD_TEST("review_e", test_review_e())
  `BD_TEST("case_putm_before_forward", test_case_putm_before_forward())
  `BD_TEST("case_replayed_forward", test_case_replayed_forward())
  `BD_TEST("case_dir_bypass", test_case_dir_bypass())
  `BD_TEST("case_snoop_result_in_p2", test_case_snoop_result_in_p2())
  `BD_TEST("case_srsp_order", test_case_srsp_order())
  `BD_TEST("wb_l1_victim", test_wb_l1_victim())
  `BD_TEST("wb_full_buffer", test_wb_full_buffer())
  `BD_TEST("wb_fwd_l1_wb", test_wb_fwd_l1_wb())
  `BD_TEST("wb_write_heavy", test_wb_write_heavy())
  `BD_TEST("wb_inv_buffer", test_wb_inv_buffer())
  `BD_TEST("review_putm_race", test_review_putm_race())
  `BD_TEST("case_model_reset_upgrade_granted", test_case_model_reset_upgrade_granted())
  `BD_TEST("case_model_reset_forward_target", test_case_model_reset_forward_target())
  `BD_TEST("case_model_reset_stale_request", test_case_model_reset_stale_request())
  `BD_TEST("case_model_reset_late_owner_store", test_case_model_reset_late_owner_store())
  `BD_TEST("remote_reuse_forward", test_remote_reuse_forward())
  `BD_TEST("remote_merge_full_buffer", test_remote_merge_full_buffer())
  `BD_TEST("remote_victim_wbb_full", test_remote_victim_wbb_full())
  `BD_TEST("remote_stale_data", test_remote_stale_data())
  `BD_TEST("remote_poison_merge", test_remote_poison_merge())
  `BD_TEST("remote_corrupt_data", test_remote_corrupt_data())
  `BD_TEST("wb_busy_bank", test_wb_busy_bank())
  `BD_TEST("hit_other_bank", test_hit_other_bank())
  `BD_TEST("log_core", test_log_core())
  `BD_TEST("reset_apb_epoch", test_reset_apb_epoch())
  `BD_TEST("backoff_cap", test_backoff_cap())
  `BD_TEST("reset_power", test_reset_power())
  `BD_TEST("fwd_eviction", test_fwd_eviction())
  `BD_TEST("reset_apb_snoop", test_reset_apb_snoop())
  `BD_TEST("fwd_before_unblock", test_fwd_before_unblock())
  `BD_TEST("reset_power_snoop", test_reset_power_snoop())
  `BD_TEST("reset_power_writeback", test_reset_power_writeback())
  `BD_TEST("reset_apb_writeback", test_reset_apb_writeback())
  `BD_TEST("capped_window", test_capped_window())
  `BD_TEST("reset_ack_resend", test_reset_ack_resend())
  `BD_TEST("unblock_order", test_unblock_order())
  `BD_TEST("unblock_order_random", test_unblock_order_random())
  `BD_TEST("slow_core_bank", test_slow_core_bank())
  `BD_TEST("log_same_cycle", test_log_same_cycle())
  `BD_TEST("esc_threshold_write", test_esc_threshold_write())
  `BD_TEST("backoff_base_write", test_backoff_base_write())
  `BD_TEST("gack_same_cycle", test_gack_same_cycle())

`include "dv/tb/bd_tb_tests_perf.svh"

`undef BD_TEST

endmodule
