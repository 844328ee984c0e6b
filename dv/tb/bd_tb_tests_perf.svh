  localparam int HIT_OPS = 1000;
  localparam real HIT_TARGET = 3.2;
  // resident sets of 1,024 and 1,600 lines, packed because the coverage build
  // cannot take an unpacked parameter array
  localparam int NUM_RESIDENT = 2;
  localparam logic [NUM_RESIDENT-1:0][15:0] RESIDENT_LINES = {16'd1600, 16'd1024};
  localparam int REMOTE_READS = 2880;

  // lines spread evenly over the banks and sets, bank first
  function automatic void spread_lines(int count, int first_tag, ref line_addr_t lines[$]);
    lines.delete();
    for (int i = 0; i < count; i++) begin
      int set;
      int tag;
      set = (i / NUM_BANKS) % NUM_SETS;
      tag = first_tag + i / (NUM_BANKS * NUM_SETS);
      lines.push_back(line_at(i % NUM_BANKS, set, tag));
    end
  endfunction

  function automatic int fabric_requests();
    int count;
    count = 0;
    foreach (dut_sent[i]) if (dut_sent[i].vnet == VNET_REQ) count++;
    return count;
  endfunction

  // A remote cluster reads each line first, so the cluster's own read finds an owner that
  // keeps S. The cores then drop their copies silently. The lines are split over both remote
  // clusters because the home lets a requester entry take only 16 generations in 1,024 cycles.
  task automatic share_lines(line_addr_t lines[$]);
    int wrong;
    foreach (lines[i]) remote_do(i % NUM_REMOTE, CMD_LOAD, lines[i]);
    wait_quiet(200000);
    $display("cycle %0d: the remote clusters have read the lines", cycle);
    foreach (lines[i]) core_do(i % NUM_CORES, CMD_LOAD, lines[i]);
    foreach (lines[i]) core_do(i % NUM_CORES, CMD_EVICT, lines[i]);
    wait_quiet(200000);
    wrong = 0;
    foreach (lines[i]) if (get_state(NUM_CORES + i % NUM_REMOTE, lines[i]) != CL_S) wrong++;
    expect_that(wrong == 0, $sformatf("%0d lines not shared with a remote cluster", wrong));
  endtask

  // stored and written back, so the cluster holds each line dirty and alone
  task automatic own_lines(line_addr_t lines[$]);
    foreach (lines[i]) core_do(i % NUM_CORES, CMD_STORE, lines[i]);
    foreach (lines[i]) core_do(i % NUM_CORES, CMD_EVICT, lines[i]);
    wait_quiet(200000);
  endtask

  // Accesses are responses and WbAcks, each a bank pass. Every request must be served
  // without the home.
  task automatic stream_hits(string name, int rdx_pct, bit all_shared, output real rate);
    stream_mark_t start;
    stream_mark_t stop;
    longint unsigned total;
    longint unsigned responses;
    longint unsigned accesses;
    int snoops;
    int requests;
    int grants[RSP_WBACK:RSP_DATAS];
    total = longint'(HIT_OPS) * NUM_CORES;
    stream_rdx_pct = rdx_pct;
    for (int c = 0; c < NUM_CORES; c++) begin
      l1_ops_left[c] = HIT_OPS;
      l1_rsp_log[c].delete();
    end
    responses = responses_delivered;
    snoops = snoops_taken;
    requests = fabric_requests();
    run_stream(total, start, stop);
    wait_quiet();

    accesses = stop.responses - start.responses + stop.wbacks - start.wbacks;
    rate = real'(accesses) / real'(stop.cycle - start.cycle);
    grants = '{default: 0};
    for (int c = 0; c < NUM_CORES; c++) foreach (l1_rsp_log[c][i]) grants[l1_rsp_log[c][i].op]++;
    $display("%s: %0d lines, %0d%% RdX, %0d requests: %0d DataS, %0d DataE, %0d DataM, %0d snoops",
             name, pool.size(), rdx_pct, responses_delivered - responses, grants[RSP_DATAS],
             grants[RSP_DATAE], grants[RSP_DATAM], snoops_taken - snoops);
    $display("%s: %0d responses and %0d WbAcks in cycles %0d to %0d, %0.3f accesses per cycle",
             name, stop.responses - start.responses, stop.wbacks - start.wbacks, start.cycle,
             stop.cycle, rate);
    $display("METRIC %s=%0.3f", name, rate);

    expect_that(responses_delivered - responses == total, $sformatf(
                "%s: %0d responses to %0d requests", name, responses_delivered - responses, total));
    expect_that(fabric_requests() == requests, $sformatf(
                "%s: %0d requests went to the home", name, fabric_requests() - requests));
    if (all_shared)
      expect_that(grants[RSP_DATAS] == total, $sformatf(
                  "%s: %0d of %0d reads answered DataS", name, grants[RSP_DATAS], total));
    expect_that(rate >= HIT_TARGET, $sformatf(
                "%s: %0.3f accesses per cycle, target %0.1f", name, rate, HIT_TARGET));
  endtask

  // Every core reads, or with rdx set takes, any line of a resident set far
  // larger than the 64 requests in flight.
  task automatic test_hit_throughput(bit rdx);
    line_addr_t lines[$];
    real rate;
    quiet_channels();

    // the fabric carries only the setup
    fabric_lat = 2;
    fabric_jitter = 0;
    spread_lines(int'(RESIDENT_LINES[1]), rdx ? 'hE00 : 'hC00, lines);
    power_on();
    if (rdx) own_lines(lines);
    else share_lines(lines);
    $display("cycle %0d: %0d lines %s", cycle, lines.size(), rdx ? "owned" : "shared");
    stream_pick = PICK_POOL;
    for (int k = 0; k < NUM_RESIDENT; k++) begin
      pool = lines[0:int'(RESIDENT_LINES[k])-1];
      if (rdx) stream_hits($sformatf("hit_rdx25_%0d", RESIDENT_LINES[k]), 25, 0, rate);
      else stream_hits($sformatf("hit_read_%0d", RESIDENT_LINES[k]), 0, 1, rate);
    end
  endtask

  // each core streams its own sixteen lines in one bank, two cores to a bank
  task automatic test_hit_banked();
    real rate;
    quiet_channels();
    pool.delete();
    for (int i = 0; i < 16 * NUM_CORES; i++)
      pool.push_back(line_at(i % NUM_BANKS, 32 + i, 'hA00 + i));
    power_on();
    own_lines(pool);
    stream_hits("hit_banked_read", 0, 0, rate);
    stream_hits("hit_banked_rdx25", 25, 0, rate);
  endtask

  function automatic real window_mean(stream_mark_t start, stream_mark_t stop, split_e which);
    int count;
    count = stop.split_count[which] - start.split_count[which];
    return count == 0 ? 0.0 : real'(stop.split_sum[which] - start.split_sum[which]) / real'(count);
  endfunction

  // RdS of fresh lines in random banks and sets, each answered a fixed round trip after its GetS
  task automatic test_remote_random();
    stream_mark_t start;
    stream_mark_t stop;
    int gets;
    int beats;
    real to_gets;
    real to_beat;
    real rate;
    quiet_channels();
    if (round_trip == 0) round_trip = 120;
    fabric_jitter = 0;
    fabric_in_order = 1;
    stream_pick = PICK_FRESH;
    pool.delete();
    power_on();
    stream_remote(REMOTE_READS / NUM_CORES, start, stop);

    rate = real'(stop.responses - start.responses) / real'(stop.cycle - start.cycle);
    $display("remote_random: %0d reads, %0d lines in cycles %0d to %0d, %0.4f lines per cycle",
             REMOTE_READS, stop.responses - start.responses, start.cycle, stop.cycle, rate);
    $display("remote_random: %0d snoops of the cores", snoops_taken);
    gets = stop.split_count[SPLIT_REQ] - start.split_count[SPLIT_REQ];
    beats = stop.split_count[SPLIT_DAT] - start.split_count[SPLIT_DAT];
    to_gets = window_mean(start, stop, SPLIT_REQ);
    to_beat = window_mean(start, stop, SPLIT_DAT);
    $display("remote_random: block cycles, request to GetS + Data to beat 0");
    $display("  every read: %0.2f + %0.2f", split_mean(SPLIT_REQ), split_mean(SPLIT_DAT));
    $display("  in the window: %0.2f over %0d GetS + %0.2f over %0d beats", to_gets, gets, to_beat,
             beats);
    show_remote_splits("remote_random", REMOTE_READS);
    $display("METRIC remote_random_req_to_gets_window=%0.2f", to_gets);
    $display("METRIC remote_random_dat_to_beat_window=%0.2f", to_beat);
    $display("METRIC remote_random_lines_per_cycle=%0.4f", rate);

    expect_that(count_sent(MSG_GETS, '0, 1) == REMOTE_READS, $sformatf(
                "%0d GetS for %0d reads", count_sent(MSG_GETS, '0, 1), REMOTE_READS));
    expect_that(trips_off == 0, $sformatf("%0d round trips are not %0d", trips_off, round_trip));
    expect_that(rate >= 0.5, $sformatf("remote reads %0.4f lines per cycle, target 0.5", rate));
  endtask

  `BD_TEST("hit_throughput", test_hit_throughput(0))
  `BD_TEST("hit_rdx", test_hit_throughput(1))
  `BD_TEST("hit_banked", test_hit_banked())
  `BD_TEST("remote_random", test_remote_random())
