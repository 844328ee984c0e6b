  // First edge with a core REQ port ready since the last cache reset. Events are labelled with
  // the cycle of the edge that samples them, as the fabric model labels its transfers.
  bit ready_seen;
  longint unsigned ready_rose;

  always @(posedge clk) begin
    if (!rst_n) ready_seen = 0;
    else if (!ready_seen && |tb.core_req_ready) begin
      ready_seen = 1;
      ready_rose = cycle;
    end
  end

  typedef struct {
    longint unsigned at;
    logic [APB_DATA_W-1:0] data;
  } status_read_t;

  status_read_t status_reads[$];
  bit status_polling;
  bit status_sampled[2];

  // STATUS read back to back, each value with the edge that ends its access
  task automatic poll_status();
    while (status_polling) begin
      logic [APB_DATA_W-1:0] data;
      reg_read(REG_STATUS, data);
      status_reads.push_back('{cycle, data});
    end
  endtask

  // ClusterReset and ClusterResetAck
  localparam int CLRESET_RESEND = 4096;

  function automatic tb_msg_t reset_ack(epoch_t epoch);
    tb_msg_t msg;
    req_tag_t tag;
    tag = '0;
    tag.cluster = cluster_t'(DUT_NODE);
    tag.epoch = epoch;
    msg = make_msg(MSG_CLRESETACK, HOME_NODE, DUT_NODE, '0, tag);
    msg.hdr.dst_epoch = epoch;
    return msg;
  endfunction

  // ClusterResets of an earlier epoch are taken out of the fabric before they reach the home
  function automatic void drop_held_resets();
    for (int i = bag[HOME_NODE][VNET_RSP].size() - 1; i >= 0; i--)
    if (bag[HOME_NODE][VNET_RSP][i].hdr.msg_type == MSG_CLRESET) bag[HOME_NODE][VNET_RSP].delete(i);
  endfunction

  int resets_from = 0;

  // the nth ClusterReset since resets_from
  function automatic int reset_sent(int nth);
    int count;
    count = 0;
    for (int i = resets_from; i < dut_sent.size(); i++)
    if (dut_sent[i].hdr.msg_type == MSG_CLRESET) begin
      if (count == nth) return i;
      count++;
    end
    return -1;
  endfunction

  task automatic wait_reset_sent(int nth, int limit);
    for (int waited = 0; waited < limit && reset_sent(nth) < 0; waited++) @(posedge clk);
    if (reset_sent(nth) < 0)
      fail(test_name, $sformatf("ClusterReset %0d not sent within %0d cycles", nth + 1, limit));
  endtask

  // the ack is put on the port at a falling edge, so the fabric shows it from the next edge
  task automatic send_reset_ack(epoch_t epoch, output longint unsigned taken);
    int acks_before;
    acks_before = received(MSG_CLRESETACK);
    @(negedge clk);
    fabric_inject(reset_ack(epoch));
    for (int waited = 0; waited < 50 && received(MSG_CLRESETACK) == acks_before; waited++)
      @(posedge clk);
    taken = 0;
    if (received(MSG_CLRESETACK) == acks_before) fail(test_name, "the ClusterResetAck was not taken");
    else taken = dut_received_cycle[last_received(MSG_CLRESETACK, '0)];
  endtask

  // An ack taken in cycle t opens the REQ ports and sets PORTS_OPEN in cycle t + 2. STATUS is
  // read every other cycle from lag cycles before the ack, so two lags see both cycles.
  task automatic ack_opens_ports(epoch_t epoch, int lag);
    longint unsigned taken;
    int index;
    wait_reset_sent(0, SWEEP_CYCLES + 200);
    index = reset_sent(0);
    if (index >= 0)
      expect_that(dut_sent[index].hdr.dst_epoch == epoch, $sformatf(
                  "ClusterReset with epoch %0d, expected %0d", dut_sent[index].hdr.dst_epoch, epoch));
    cycles(20);
    expect_that(!ready_seen, "REQ ports open before any ClusterResetAck");
    status_reads.delete();
    status_polling = 1;
    taken = 0;
    fork
      poll_status();
      begin
        cycles(lag);
        send_reset_ack(epoch, taken);
        cycles(12);
        status_polling = 0;
      end
    join
    $display("epoch %0d: ClusterResetAck taken at cycle %0d, REQ ports ready from %0d", epoch, taken,
             ready_seen ? ready_rose : 0);
    expect_that(ready_seen && ready_rose == taken + 2, $sformatf(
                "ClusterResetAck taken at cycle %0d, REQ ports ready from %0d, expected %0d", taken,
                ready_seen ? ready_rose : 0, taken + 2));
    foreach (status_reads[i]) begin
      bit open;
      open = status_reads[i].data[1];
      expect_that(open == (status_reads[i].at >= taken + 2), $sformatf(
                  "PORTS_OPEN %0d at cycle %0d, ClusterResetAck taken at cycle %0d", open,
                  status_reads[i].at, taken));
      if (status_reads[i].at == taken + 1) status_sampled[0] = 1;
      if (status_reads[i].at == taken + 2) status_sampled[1] = 1;
    end
  endtask

  // The home never answers the ClusterReset, so each ack comes from the test. The ack of the
  // last reset arrives while the resend waits on a stalled RSP port.
  task automatic test_reset_ack_resend();
    line_addr_t lines[$];
    longint unsigned first;
    longint unsigned offered;
    longint unsigned taken;
    longint unsigned resent;
    int index;
    quiet_channels();
    hold_message(MSG_CLRESET, DUT_NODE, '0, 1, HOLD_FOREVER, -1);

    // ordinary acks after a power-on reset and a cache reset
    power_on_release();
    ack_opens_ports(2'd0, 6);
    drop_held_resets();
    resets_from = dut_sent.size();
    cache_reset_release();
    ack_opens_ports(2'd1, 7);
    drop_held_resets();
    expect_that(status_sampled[0] && status_sampled[1],
                "STATUS was not read in both cycles after the ClusterResetAck");

    // the ack meets a resend that waits for the port
    resets_from = dut_sent.size();
    cache_reset_release();
    wait_reset_sent(0, SWEEP_CYCLES + 200);
    first = dut_sent_cycle[reset_sent(0)];
    while (cycle < first + CLRESET_RESEND - 64) @(posedge clk);
    out_hold[VNET_RSP] = 1;
    for (int c = 0; c < 4; c++) begin
      lines.push_back(line_at(c, 44, 'hE40 + c));
      core_do(c, CMD_STORE, lines[c]);
    end
    l1_eager = 1;
    for (int waited = 0; waited < 400 && !tb.fab_rsp_out_valid; waited++) @(posedge clk);
    offered = cycle;
    expect_that(tb.fab_rsp_out_valid, "no resend of the ClusterReset offered");
    cycles(10);
    send_reset_ack(2'd2, taken);
    for (int waited = 0; waited < 300; waited++) begin
      @(posedge clk);
      if (ready_seen) break;
    end
    expect_that(!ready_seen, $sformatf(
                "REQ ports ready at cycle %0d, ClusterResetAck taken at %0d, resend offered at %0d and still waiting",
                ready_rose, taken, offered));
    begin
      logic [APB_DATA_W-1:0] data;
      reg_read(REG_STATUS, data);
      expect_that(!data[1], $sformatf("STATUS %h at cycle %0d while the resend waits", data, cycle));
    end
    expect_that(reset_sent(1) < 0, "the resend left while the RSP port was held");
    out_hold[VNET_RSP] = 0;
    wait_reset_sent(1, 50);
    stop_holding(MSG_CLRESET, DUT_NODE);
    void'(release_from(MSG_CLRESET, DUT_NODE, HOME_NODE, '0, 1));
    for (int waited = 0; waited < 50 && !ready_seen; waited++) @(posedge clk);
    index = reset_sent(1);
    resent = index < 0 ? 0 : dut_sent_cycle[index];
    $display("resend offered at %0d, ClusterResetAck taken at %0d, resend taken at %0d, REQ ports ready from %0d",
             offered, taken, resent, ready_seen ? ready_rose : 0);
    expect_that(ready_seen && ready_rose > resent && ready_rose <= resent + 4, $sformatf(
                "REQ ports ready from %0d, resend taken at %0d", ready_seen ? ready_rose : 0, resent));
    l1_eager = 0;

    // the cluster works at epoch 2
    wait_cores();
    foreach (lines[i]) remote_do(i % NUM_REMOTE, CMD_LOAD, lines[i]);
    wait_quiet();
    expect_epoch(2'd2, "after the resend");
  endtask

  // Messages about a line wait for the Unblock of its grant
  task automatic test_unblock_order();
    line_addr_t line;
    int mark;
    int unblock;
    longint unsigned data_at;
    quiet_channels();
    power_on();
    line = line_at(1, 30, 'hE00);
    remote_run(0, CMD_LOAD, line);
    remote_run(1, CMD_LOAD, line);
    wait_quiet();
    mark = dut_sent.size();

    // the Unblock of core 0's fill waits on the RSP port while core 1 asks for the line
    core_do(0, CMD_LOAD, line);
    wait_for_sent(MSG_GETS, line, 1, 200);
    out_hold[VNET_RSP] = 1;
    wait_received(MSG_DATA, line, 400);
    data_at = received_cycle(MSG_DATA, line);
    wait_core(0);
    core_do(1, CMD_STORE, line);
    cycles(300);
    begin
      fab_msg_t waiting;
      waiting = tb.fab_rsp_out_msg;
      expect_that(tb.fab_rsp_out_valid && waiting.hdr.msg_type == MSG_UNBLOCK &&
                      waiting.hdr.addr == line, "the Unblock is not waiting on the RSP port");
    end
    for (int i = mark; i < dut_sent.size(); i++)
      expect_that(dut_sent[i].hdr.addr != line || dut_sent[i].hdr.msg_type == MSG_GETS, $sformatf(
                  "%s sent at cycle %0d, the Data taken at %0d and its Unblock still waiting",
                  msg_text(dut_sent[i]), dut_sent_cycle[i], data_at));
    out_hold[VNET_RSP] = 0;
    wait_core(1);
    wait_quiet();

    unblock = sent_index(MSG_UNBLOCK, line, mark);
    expect_that(unblock >= 0, "no Unblock for the fill");
    expect_that(last_op(1) == RSP_DATAM, $sformatf("l1_1 got %s", last_op(1).name()));
    expect_that(last_sent(MSG_GETX, line) > unblock, "no GetX after the Unblock");
    remote_do(0, CMD_LOAD, line);
    wait_quiet();
  endtask

  // random traffic with every outbound port stalled in stretches, over a set that overflows
  task automatic test_unblock_order_random();
    out_stretch_pct = 3;
    out_stretch_max = 120;
    l1_evict_pct = 15;
    build_pool(pool_size, pool_conflict);
    power_on();
    run_random(40);
    out_stretch_pct = 0;
    read_back_pool();
  endtask

  // A hit may take the no-load hit latency of the requirements (8 cycles) plus one bank pass
  // for each request of the closed core that can be ahead of it (one per ID).
  localparam int HIT_BOUND = 8 + (1 << TXN_ID_W);

  // A replay may also take the three cycles from a GrantAck to its lock's release and the
  // waiter's pass in P0 (cycles 127 to 130 of the remote read budget in doc/design.rst).
  localparam int REPLAY_BOUND = HIT_BOUND + 3;
  localparam int SLOW_BANK = 2;
  localparam int CLOSED_CYCLES = 1500;

  // lines the cluster holds in S beside another cluster, with no L1 copy
  task automatic make_shared(line_addr_t lines[$]);
    make_resident(lines, 5);
    foreach (lines[i]) remote_do(i % NUM_REMOTE, CMD_LOAD, lines[i]);
    wait_quiet();
  endtask

  // core 0 stops taking responses and sends a read hit on every ID to the bank
  task automatic close_core(line_addr_t reads[$]);
    longint unsigned start;
    start = cycle;
    rsp_hold[0] = 1;
    foreach (reads[i]) core_do(0, CMD_LOAD, reads[i]);
    for (int waited = 0; waited < 200; waited++) begin
      int taken;
      @(posedge clk);
      taken = 0;
      foreach (reads[i]) if (seen_index(SEEN_CORE_REQ, 0, reads[i], start) >= 0) taken++;
      if (taken == reads.size()) break;
    end
    cycles(30);
  endtask

  // the first beat of a core's response for a line at or after a cycle, or -1
  task automatic wait_first_beat(int core, line_addr_t addr, longint unsigned from, int limit,
                                 output int at);
    at = -1;
    for (int waited = 0; waited < limit && at < 0; waited++) begin
      @(posedge clk);
      at = seen_cycle(SEEN_CORE_DATA, core, addr, from);
    end
  endtask

  task automatic open_core(line_addr_t reads[$]);
    rsp_hold[0] = 0;
    wait_cores();
    foreach (reads[i]) core_do(0, CMD_EVICT, reads[i]);
    wait_quiet();
  endtask

  // A core that holds its response port closed must not stop another core's hits in the same
  // bank, whether they arrive fresh or replay after a line lock.
  task automatic test_slow_core_bank();
    line_addr_t reads[$];
    line_addr_t hit;
    line_addr_t locked;
    longint unsigned asked;
    int released;
    int taken;
    int beat;
    line_addr_t others[$];
    quiet_channels();
    power_on();
    port_watch = 1;
    for (int i = 0; i < (1 << TXN_ID_W); i++) reads.push_back(line_at(SLOW_BANK, 20 + i, 'hF00 + i));
    hit = line_at(SLOW_BANK, 30, 'hF10);
    locked = line_at(SLOW_BANK, 31, 'hF11);
    others = '{hit, locked};
    make_shared(reads);
    make_shared(others);

    // a fresh hit of core 1
    close_core(reads);
    asked = cycle;
    core_do(1, CMD_LOAD, hit);
    wait_first_beat(1, hit, asked, CLOSED_CYCLES, beat);
    taken = seen_cycle(SEEN_CORE_REQ, 1, hit, asked);
    $display("core 1 hit: request taken at %0d, first beat at %0d, core 0 closed", taken, beat);
    expect_that(beat >= 0 && beat - taken <= HIT_BOUND, $sformatf(
                "core 1's hit on %s taken at cycle %0d not answered within %0d cycles while core 0 holds %0d reads of bank %0d with its RSP port closed (first beat %0s)",
                hex_addr(hit), taken, HIT_BOUND, reads.size(), SLOW_BANK,
                beat < 0 ? $sformatf("not within %0d cycles", CLOSED_CYCLES) :
                    $sformatf("at cycle %0d", beat)));
    open_core(reads);
    core_run(1, CMD_EVICT, hit);

    // a hit of core 1 that waits on core 2's line lock and replays once it is released
    srsp_hold[2] = 1;
    core_do(2, CMD_LOAD, locked);
    for (int waited = 0; waited < 200 && get_state(2, locked) == CL_I; waited++) @(posedge clk);
    expect_that(get_state(2, locked) != CL_I, "core 2 did not get the line it locks");
    close_core(reads);
    asked = cycle;
    core_do(1, CMD_LOAD, locked);
    cycles(40);
    expect_that(seen_cycle(SEEN_CORE_DATA, 1, locked, asked) < 0,
                "core 1 was answered before core 2's GrantAck");
    srsp_hold[2] = 0;
    for (int waited = 0; waited < 100 && seen_cycle(SEEN_GRANTACK, 2, locked) < 0; waited++)
      @(posedge clk);
    released = seen_cycle(SEEN_GRANTACK, 2, locked);
    wait_first_beat(1, locked, asked, CLOSED_CYCLES, beat);
    $display("core 1 replay: GrantAck of core 2 taken at %0d, first beat at %0d, core 0 closed",
             released, beat);
    expect_that(beat >= 0 && released >= 0 && beat - released <= REPLAY_BOUND, $sformatf(
                "core 1's hit on %s not answered within %0d cycles of the GrantAck that releases its lock, taken at cycle %0d, while core 0 holds %0d reads of bank %0d with its RSP port closed (first beat %0s)",
                hex_addr(locked), REPLAY_BOUND, released, reads.size(), SLOW_BANK,
                beat < 0 ? $sformatf("not within %0d cycles", CLOSED_CYCLES) :
                    $sformatf("at cycle %0d", beat)));
    open_core(reads);
    wait_quiet();
    foreach (reads[i]) remote_do(i % NUM_REMOTE, CMD_LOAD, reads[i]);
    wait_quiet();
  endtask

  // one report of each source that a message at the ports can raise, by LOG_DATA0.SOURCE
  typedef enum int {
    REPORT_FABRIC,
    REPORT_CORE,
    REPORT_TRACKER,
    REPORT_RAC,
    REPORT_FWD,
    REPORT_WBB,
    REPORT_ECC,
    NUM_REPORTS
  } report_e;

  localparam syndrome_e REPORT_SYNDROME[NUM_REPORTS] = '{
      SYN_BAD_TYPE,
      SYN_REQ_OPCODE,
      SYN_GRANTACK_NONE,
      SYN_NO_ENTRY,
      SYN_SEQ_WINDOW,
      SYN_NO_ENTRY,
      SYN_ECC_CORRECTED
  };

  localparam int ECC_READER = 7;

  line_addr_t report_line;
  line_addr_t ecc_line;

  function automatic req_tag_t own_tag(int entry);
    req_tag_t tag;
    tag = '0;
    tag.cluster = cluster_t'(DUT_NODE);
    tag.epoch = dut_epoch;
    tag.entry = RAC_W'(entry);
    return tag;
  endfunction

  // the undefined type goes on the port that the other report does not use
  function automatic void raise_report(report_e kind, vnet_e fabric_port);
    tb_msg_t msg;
    raw_core_t raw;
    case (kind)
      REPORT_FABRIC: begin
        msg = make_msg(MSG_NACK, HOME_NODE, DUT_NODE, report_line, own_tag(7));
        msg.hdr.msg_type = msg_type_e'(5'd7);
        msg.vnet = fabric_port;
        fabric_inject(msg);
      end
      REPORT_CORE: begin
        raw = '{srsp: 0, op: 2'd3, id: txn_id_t'(6), tag: '0, addr: report_line};
        l1_raw[5].push_back(raw);
      end
      REPORT_TRACKER: begin
        raw = '{srsp: 1, op: SRSP_GRANTACK, id: txn_id_t'(2), tag: '0, addr: report_line};
        l1_raw[6].push_back(raw);
      end
      REPORT_RAC: begin
        msg = make_msg(MSG_DATA, HOME_NODE, DUT_NODE, report_line, own_tag(40));
        msg.hdr.grant = GRANT_S;
        msg.data = make_line(report_line, 0);
        fabric_inject(msg);
      end
      REPORT_FWD: begin
        req_tag_t tag;
        tag = '0;
        tag.cluster = 3'd1;
        msg = make_msg(MSG_FWDGETS, HOME_NODE, DUT_NODE, report_line, tag);
        msg.hdr.seq = SEQ_W'(200);
        msg.hdr.dst_epoch = dut_epoch;
        fabric_inject(msg);
      end
      REPORT_WBB: begin
        msg = make_msg(MSG_WBACK, HOME_NODE, DUT_NODE, report_line, own_tag(3));
        fabric_inject(msg);
      end
      default: core_do(ECC_READER, CMD_LOAD, ecc_line);
    endcase
  endfunction

  function automatic vnet_e fabric_port_beside(report_e other);
    return other inside {REPORT_WBB} ? VNET_FWD : VNET_RSP;
  endfunction

  // empty log, counters, overflow and interrupt status, and the ECC line out of its reader's L1
  task automatic clear_log();
    logic [APB_DATA_W-1:0] status;
    wait_core(ECC_READER);
    if (get_state(ECC_READER, ecc_line) != CL_I) core_run(ECC_READER, CMD_EVICT, ecc_line);
    reg_read(REG_LOG_STATUS, status);
    repeat (int'(status[4:0])) reg_write(REG_LOG_POP, 32'h1);
    reg_write(REG_CNT_CLEAR, 32'h1FF);
    reg_write(REG_IRQ_STATUS, 32'hFF);
    reg_expect(REG_LOG_STATUS, '0, "LOG_STATUS after the clear");
    expect_that(!irq, "irq still asserted after the clear");
  endtask

  // cycles from a report's message at the port to the interrupt it raises
  task automatic report_delay(report_e kind, vnet_e fabric_port, output int delay);
    longint unsigned start;
    logic [APB_DATA_W-1:0] data;
    clear_log();
    @(negedge clk);
    raise_report(kind, fabric_port);
    start = cycle;
    delay = -1;
    for (int waited = 0; waited < 60 && delay < 0; waited++) begin
      @(posedge clk);
      if (irq) delay = int'(cycle - start);
    end
    cycles(20);
    reg_read(REG_LOG_STATUS, data);
    expect_that(data == 32'h1, $sformatf("LOG_STATUS %h after one %s report", data, kind.name()));
    reg_read(REG_LOG_DATA0, data);
    expect_that(data[4:0] == REPORT_SYNDROME[kind] && int'(data[10:8]) == int'(kind), $sformatf(
                "LOG_DATA0 %h after one %s report, expected syndrome %s source %0d", data,
                kind.name(), REPORT_SYNDROME[kind].name(), int'(kind)));
    expect_that(delay >= 0, $sformatf("no interrupt from a %s report", kind.name()));
  endtask

  // Two reports, the second message offset cycles after the first. Returns whether they met.
  task automatic report_pair(report_e first, report_e second, int offset, output bit met);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] data;
    report_e kept;
    vnet_e port;
    clear_log();
    port = fabric_port_beside(first == REPORT_FABRIC ? second : first);
    @(negedge clk);
    if (offset >= 0) raise_report(first, port);
    else raise_report(second, port);
    repeat (offset >= 0 ? offset : -offset) @(negedge clk);
    if (offset >= 0) raise_report(second, port);
    else raise_report(first, port);
    cycles(40);
    reg_read(REG_LOG_STATUS, status);
    met = status[4:0] == 5'd1 && status[31:16] == 16'd1;
    expect_that(met || status == 32'h2, $sformatf(
                "LOG_STATUS %h after a %s and a %s report %0d cycles apart", status, first.name(),
                second.name(), offset));
    if (!met) return;
    kept = first < second ? first : second;
    reg_read(REG_LOG_DATA0, data);
    expect_that(int'(data[10:8]) == int'(kept) && data[4:0] == REPORT_SYNDROME[kept], $sformatf(
                "LOG_DATA0 %h (source %0d, syndrome %0d) kept of a %s and a %s report in one cycle, expected source %0d",
                data, data[10:8], data[4:0], first.name(), second.name(), int'(kept)));
  endtask

  localparam int MEET_SPREAD = 4;

  // Every pair of sources is raised in one cycle, found around the offset at which their
  // interrupts line up, and the log must keep the lower source.
  task automatic test_log_same_cycle();
    int delay[NUM_REPORTS][NUM_VNETS];
    power_on();
    quiet_channels();
    report_line = line_at(1, 33, 'hF40);

    // A single error is planted in a line that the cluster then shares with another cluster,
    // so every read hit of the line reports it. FLIP 0 then disarms the other banks.
    ecc_line = line_at(0, 34, 'hF48);
    core_run(4, CMD_STORE, ecc_line);
    reg_write(REG_ECC_INJECT, 32'h101);
    core_run(4, CMD_EVICT, ecc_line);
    reg_write(REG_ECC_INJECT, 32'h100);
    remote_run(0, CMD_LOAD, ecc_line);
    wait_quiet();
    reg_write(REG_IRQ_ENABLE, 32'hFF);
    for (int k = 0; k < NUM_REPORTS; k++) begin
      report_e kind;
      kind = report_e'(k);
      report_delay(kind, VNET_RSP, delay[k][VNET_RSP]);
      $display("%s: interrupt %0d cycles after the message", kind.name(), delay[k][VNET_RSP]);
    end
    report_delay(REPORT_FABRIC, VNET_FWD, delay[REPORT_FABRIC][VNET_FWD]);
    for (int first = 0; first < NUM_REPORTS; first++)
    for (int second = first + 1; second < NUM_REPORTS; second++) begin
      int centre;
      int meets;
      vnet_e port;
      report_e one;
      report_e other;
      one = report_e'(first);
      other = report_e'(second);
      port = fabric_port_beside(first == REPORT_FABRIC ? other : one);
      centre = delay[first][first == REPORT_FABRIC ? port : VNET_RSP] - delay[second][VNET_RSP];
      meets = 0;
      for (int offset = centre - MEET_SPREAD; offset <= centre + MEET_SPREAD; offset++) begin
        bit met;
        report_pair(one, other, offset, met);
        if (met) begin
          meets++;
          $display("%s and %s met with the second message %0d cycles after the first", one.name(),
                   other.name(), offset);
        end
      end
      expect_that(meets > 0, $sformatf("%s and %s never met, offsets %0d to %0d", one.name(),
                                       other.name(), centre - MEET_SPREAD, centre + MEET_SPREAD));
    end
    clear_log();
  endtask

  // ESC_THRESHOLD goes from 0 to 15 around a read that the home Nacks, with the write's access
  // phase swept over the cycles around the request. Attempts from ESC_THRESHOLD on are
  // escalated, and a request once escalated stays so.
  localparam int ESC_SWEEP = 26;

  task automatic test_esc_threshold_write();
    int window_seen;
    quiet_channels();
    power_on();
    port_watch = 1;
    window_seen = 0;
    for (int delay = 0; delay < ESC_SWEEP; delay++) begin
      line_addr_t line;
      int mark;
      int asked;
      longint unsigned written;
      int offset;
      int gets[$];
      line = line_at(3, 50 + delay, 'hF80 + delay);
      reg_write(REG_ESC_THRESHOLD, 32'h0);

      // another cluster keeps the line busy at the home
      remote_unblock_delay = 400;
      remote_do(1, CMD_STORE, line);
      wait_home_busy(200);
      cycles(3 * fabric_lat + 40);
      remote_unblock_delay = 0;

      mark = dut_sent.size();
      written = 0;
      fork
        begin
          @(negedge clk);
          cycles(8);
          core_do(6, CMD_LOAD, line);
        end
        begin
          cycles(delay);
          reg_write(REG_ESC_THRESHOLD, 32'hF);
          written = cycle;
        end
      join
      wait_core(6);
      wait_quiet();
      asked = seen_cycle(SEEN_CORE_REQ, 6, line);
      offset = int'(written) - asked;
      for (int i = mark; i < dut_sent.size(); i++)
      if (dut_sent[i].hdr.msg_type == MSG_GETS && dut_sent[i].hdr.addr == line) gets.push_back(i);
      $display("ESC_THRESHOLD written %0d cycles after the RdS: %0d attempts, escalated %s",
               offset, gets.size(), escalated_text(gets));
      expect_that(gets.size() >= 2, $sformatf(
                  "write %0d cycles after the RdS: %0d GetS for %s, expected a retry", offset,
                  gets.size(), hex_addr(line)));
      if (gets.size() == 0) continue;
      if (offset <= 0)
        expect_that(!dut_sent[gets[0]].hdr.tag.escalated, $sformatf(
                    "write %0d cycles after the RdS: attempt 0 escalated with ESC_THRESHOLD 15",
                    offset));
      if (dut_sent_cycle[gets[0]] < written)
        expect_that(dut_sent[gets[0]].hdr.tag.escalated, $sformatf(
                    "write %0d cycles after the RdS: attempt 0, sent at cycle %0d with ESC_THRESHOLD 0, not escalated",
                    offset, dut_sent_cycle[gets[0]]));
      else if (offset > 0) window_seen++;
      for (int k = 1; k < gets.size(); k++)
        expect_that(!dut_sent[gets[k-1]].hdr.tag.escalated || dut_sent[gets[k]].hdr.tag.escalated,
                    $sformatf(
                    "write %0d cycles after the RdS (cycle %0d): %s at cycle %0d follows the escalated attempt %0d",
                    offset, written, msg_text(dut_sent[gets[k]]), dut_sent_cycle[gets[k]],
                    dut_sent[gets[k-1]].hdr.tag.attempt));
      remote_do(0, CMD_LOAD, line);
      wait_quiet();
    end
    expect_that(window_seen > 0, "no write fell between the RdS and its GetS");
  endtask

  function automatic string escalated_text(int gets[$]);
    string text;
    text = "";
    foreach (gets[i]) text = {text, dut_sent[gets[i]].hdr.tag.escalated ? "1" : "0"};
    return text;
  endfunction

  // BACKOFF_BASE written around Nacks that the test lets onto the RSP port one at a time
  localparam int BASE_LINES = 4;
  localparam int BASE_PAIRS = 4;
  localparam int BASE_OFFSETS = 6;
  localparam logic [BASE_OFFSETS-1:0][7:0] BASE_OFFSET = {8'sd6, 8'sd3, 8'sd2, 8'sd1, 8'sd0, -8'sd2};
  localparam logic [BASE_PAIRS-1:0][7:0] BASE_HIGH = {8'd64, 8'd120, 8'd255, 8'd214};
  localparam logic [BASE_PAIRS-1:0][7:0] BASE_LOW = {8'd0, 8'd1, 8'd10, 8'd83};
  localparam int BASE_RESET = 'h10;
  localparam int BASE_ROUNDS = 2;
  localparam int BASE_FAULT_REPEATS = 4;

  typedef struct {
    int offset;
    logic [7:0] old_base;
    logic [7:0] new_base;
    req_tag_t tag;
    longint unsigned written;
  } base_write_t;

  typedef struct {
    longint unsigned at;
    logic [7:0] value;
  } base_value_t;

  base_value_t base_history[$];

  task automatic write_base(logic [7:0] value);
    reg_write(REG_BACKOFF_BASE, 32'(value));
    base_history.push_back('{cycle, value});
  endtask

  // A write takes effect after the cycle in which its access completes.
  function automatic int base_in(longint unsigned at);
    int value;
    value = BASE_RESET;
    foreach (base_history[i]) if (base_history[i].at < at) value = int'(base_history[i].value);
    return value;
  endfunction

  function automatic int retry_window(int base, int attempt, bit escalated);
    int window;
    window = escalated ? base : base << attempt;
    if (window > BACKOFF_CAP) window = BACKOFF_CAP;
    return window == 0 ? 1 : window;
  endfunction

  // the held Nack of the lowest attempt
  function automatic bit held_nack(output req_tag_t tag);
    bit found;
    found = 0;
    foreach (bag[DUT_NODE][VNET_RSP][i])
    if (bag[DUT_NODE][VNET_RSP][i].hdr.msg_type == MSG_NACK && bag[DUT_NODE][VNET_RSP][i].due > cycle &&
          (!found || bag[DUT_NODE][VNET_RSP][i].hdr.tag.attempt < tag.attempt)) begin
      tag   = bag[DUT_NODE][VNET_RSP][i].hdr.tag;
      found = 1;
    end
    return found;
  endfunction

  function automatic void release_nack(req_tag_t tag);
    foreach (bag[DUT_NODE][VNET_RSP][i])
    if (bag[DUT_NODE][VNET_RSP][i].hdr.msg_type == MSG_NACK &&
        bag[DUT_NODE][VNET_RSP][i].hdr.tag == tag)
      bag[DUT_NODE][VNET_RSP][i].due = 0;
  endfunction

  function automatic int nack_taken(req_tag_t tag);
    for (int i = dut_received.size() - 1; i >= 0; i--)
    if (dut_received[i].fault == 0 && dut_received[i].hdr.msg_type == MSG_NACK &&
        dut_received[i].hdr.tag == tag)
      return int'(dut_received_cycle[i]);
    return -1;
  endfunction

  // A Nack let out at a falling edge is shown from the next rising edge and taken at the one
  // after. A write started at a rising edge completes two rising edges later.
  task automatic nack_beside_write(req_tag_t tag, int offset, logic [7:0] value,
                                   output longint unsigned written);
    @(posedge clk);
    fork
      begin
        cycles(offset < 0 ? -offset : 0);
        @(negedge clk);
        release_nack(tag);
      end
      begin
        cycles(offset > 0 ? offset : 0);
        write_base(value);
        written = cycle;
      end
    join
  endtask

  function automatic void plan_base_writes(int threshold, ref base_write_t plan[$]);
    base_write_t item;
    plan.delete();
    for (int round = 0; round < BASE_ROUNDS; round++)
    for (int k = 0; k < BASE_OFFSETS; k++)
    for (int grow = 0; grow < 2; grow++) begin
      int pair;
      pair = rnd(BASE_PAIRS);
      item.offset = int'($signed(BASE_OFFSET[k]));
      item.old_base = grow ? BASE_LOW[pair] : BASE_HIGH[pair];
      item.new_base = grow ? BASE_HIGH[pair] : BASE_LOW[pair];
      plan.insert(rnd(plan.size() + 1), item);
    end

    // 214 to 83 in the cycle after the Nack, several times
    if (threshold == 2)
      for (int i = 0; i < BASE_FAULT_REPEATS; i++) begin
        item.offset = 1;
        item.old_base = 8'd214;
        item.new_base = 8'd83;
        plan.insert(rnd(plan.size() + 1), item);
      end
  endfunction

  // timed writes by the offset reached (index offset + BASE_SPAN) and direction
  localparam int BASE_SPAN = 16;
  int base_covered[2 * BASE_SPAN][2];
  // draws past the window of the value that did not apply: writes up to the Nack's cycle, later ones
  int base_telling[2];

  // Every Nack of the lines is matched to its retry by entry, generation and attempt. A retry
  // later than its window is legal only if the REQ port took another request in every cycle
  // from the end of the window on.
  task automatic check_base_retries(line_addr_t lines[$], int threshold, int sent_mark,
                                    int received_mark, base_write_t plan[$]);
    int retry_of[int];
    bit port_taken[longint unsigned];
    int checked;
    for (int s = sent_mark; s < dut_sent.size(); s++)
    if (dut_sent[s].vnet == VNET_REQ) begin
      retry_of[attempt_key(dut_sent[s].hdr.tag)] = s;
      port_taken[dut_sent_cycle[s]] = 1;
    end
    checked = 0;
    for (int r = received_mark; r < dut_received.size(); r++) begin
      req_tag_t tag;
      int attempt;
      int base;
      int window;
      int delay;
      int retry;
      int idle;
      longint unsigned taken;
      if (dut_received[r].fault != 0 || dut_received[r].hdr.msg_type != MSG_NACK ||
          !(dut_received[r].hdr.addr inside {lines}))
        continue;
      tag = dut_received[r].hdr.tag;
      taken = dut_received_cycle[r];
      attempt = int'(tag.attempt);
      base = base_in(taken + 1);
      tag.attempt = tag.attempt + 1;
      if (!retry_of.exists(attempt_key(tag))) begin
        fail(test_name, $sformatf("no retry after the Nack of attempt %0d of entry %0d taken at cycle %0d",
                                  attempt, tag.entry, taken));
        continue;
      end
      retry = retry_of[attempt_key(tag)];
      window = retry_window(base, attempt, dut_sent[retry].hdr.tag.escalated);
      delay = int'(dut_sent_cycle[retry] - taken) - 3;
      idle = 0;
      for (longint unsigned c = taken + 3 + longint'(window); c < dut_sent_cycle[retry]; c++)
        if (!port_taken.exists(c)) idle++;
      checked++;
      expect_that(delay >= 1 && (delay <= window || idle == 0), $sformatf(
                  "retry of entry %0d attempt %0d taken at cycle %0d, %0d + 3 cycles after its Nack at %0d, BACKOFF_BASE %0d in cycle %0d, window %0d, REQ port idle in %0d cycles past the window",
                  tag.entry, attempt + 1, dut_sent_cycle[retry], delay, taken, base, taken + 1,
                  window, idle));
      expect_that(dut_sent[retry].hdr.tag.escalated == (attempt + 1 >= threshold), $sformatf(
                  "retry with attempt %0d has escalated %b, ESC_THRESHOLD %0d", attempt + 1,
                  dut_sent[retry].hdr.tag.escalated, threshold));

      // a timed write: the offset reached and whether the draw tells the two values apart
      foreach (plan[i])
      if (plan[i].tag == dut_received[r].hdr.tag) begin
        int offset;
        int other;
        bit grow;
        offset = int'(plan[i].written) - int'(taken);
        grow = plan[i].new_base > plan[i].old_base;
        if (offset > -BASE_SPAN && offset < BASE_SPAN) base_covered[offset+BASE_SPAN][grow]++;
        other = retry_window(offset > 0 ? plan[i].new_base : plan[i].old_base, attempt,
                             dut_sent[retry].hdr.tag.escalated);
        if (delay > other) base_telling[offset > 0]++;
        $display("Nack of entry %0d attempt %0d at cycle %0d, BACKOFF_BASE %0d to %0d at cycle %0d (t %0s%0d): window %0d, other %0d, d %0d",
                 tag.entry, attempt, taken, plan[i].old_base, plan[i].new_base, plan[i].written,
                 offset < 0 ? "-" : "+", offset < 0 ? -offset : offset, window, other, delay);
      end
    end
    $display("ESC_THRESHOLD %0d: %0d retries checked", threshold, checked);
    expect_that(checked >= plan.size(), $sformatf("%0d retries checked for %0d timed writes", checked,
                                                 plan.size()));
  endtask

  task automatic test_backoff_base_write();
    req_bound = 20000;
    quiet_channels();
    power_on();
    write_base(8'd214);
    for (int phase = 0; phase < 2; phase++) begin
      int threshold;
      line_addr_t lines[$];
      base_write_t plan[$];
      int sent_mark;
      int received_mark;
      threshold = phase == 0 ? 2 : 15;
      reg_write(REG_ESC_THRESHOLD, 32'(threshold));
      plan_base_writes(threshold, plan);
      for (int i = 0; i < BASE_LINES; i++) lines.push_back(line_at(i, 60 + i, 'hD00 + 16 * phase + i));

      // the remote clusters keep every line busy at the home, and every Nack is held
      foreach (lines[i]) begin
        hold_message(MSG_UNBLOCK, 1 + i % NUM_REMOTE, lines[i], 0, HOLD_FOREVER, 1);
        remote_do(i % NUM_REMOTE, CMD_STORE, lines[i]);
      end
      wait_remotes(2000);
      hold_message(MSG_NACK, HOME_NODE, '0, 1, HOLD_FOREVER, -1);
      sent_mark = dut_sent.size();
      received_mark = dut_received.size();
      foreach (lines[i]) core_do(i, CMD_LOAD, lines[i]);

      foreach (plan[i]) begin
        req_tag_t tag;
        bit found;
        longint unsigned written;
        found = 0;
        for (int waited = 0; waited < 1000 && !found; waited++) begin
          @(posedge clk);
          found = held_nack(tag);
        end
        if (!found) begin
          fail(test_name, $sformatf("no Nack held for timed write %0d of %0d", i, plan.size()));
          break;
        end
        if (base_history[$].value != plan[i].old_base) write_base(plan[i].old_base);
        plan[i].tag = tag;
        nack_beside_write(tag, plan[i].offset, plan[i].new_base, written);
        plan[i].written = written;
        for (int waited = 0; waited < 100 && nack_taken(tag) < 0; waited++) @(posedge clk);
        expect_that(nack_taken(tag) >= 0, $sformatf("the Nack of attempt %0d was not taken",
                                                   tag.attempt));
      end

      // free the lines
      stop_holding(MSG_NACK, HOME_NODE);
      void'(release_from(MSG_NACK, HOME_NODE, DUT_NODE, '0, 1));
      foreach (lines[i]) void'(release_from(MSG_UNBLOCK, 1 + i % NUM_REMOTE, HOME_NODE, lines[i], 0));
      wait_cores();
      wait_quiet();
      foreach (lines[i])
        expect_that(get_state(i, lines[i]) == CL_S, $sformatf("l1_%0d holds %s in %s after its read",
                    i, hex_addr(lines[i]), get_state(i, lines[i]).name()));
      check_base_retries(lines, threshold, sent_mark, received_mark, plan);
    end

    // every offset in both directions, and draws that only one of the two values allows
    for (int k = 0; k < BASE_OFFSETS; k++)
    for (int grow = 0; grow < 2; grow++) begin
      int offset;
      offset = int'($signed(BASE_OFFSET[k]));
      expect_that(base_covered[offset+BASE_SPAN][grow] > 0, $sformatf(
                  "no write that %s the window completed %0d cycles after a Nack",
                  grow ? "grows" : "shrinks", offset));
    end
    $display("draws past the window of the other value: %0d for writes up to the Nack's cycle, %0d for later ones",
             base_telling[0], base_telling[1]);
    expect_that(base_telling[0] > 0 && base_telling[1] > 0,
                "no draw told the values before and after the write apart");
  endtask

  // core transfers around GrantAcks
  typedef enum int {
    GACK_REQ,
    GACK_ACK,
    GACK_BEAT
  } gack_kind_e;

  typedef struct {
    gack_kind_e kind;
    longint unsigned at;
    int core;
    int id;
    line_addr_t addr;
    int op;
  } gack_seen_t;

  bit gack_watch = 0;
  gack_seen_t gack_seen[$];

  function automatic void gack_see(gack_kind_e kind, int core, logic [TXN_ID_W-1:0] id,
                                   logic [PA_W-1:0] pa, int op);
    gack_seen.push_back('{kind, cycle, core, int'(id), pa[PA_W-1:LINE_OFFSET_W], op});
  endfunction

  always @(posedge clk) begin
    if (gack_watch && rst_n)
      for (int c = 0; c < NUM_CORES; c++) begin
        if (tb.core_srsp_valid[c] && tb.core_srsp_ready[c] && tb.core_srsp_op[c] == SRSP_GRANTACK)
          gack_see(GACK_ACK, c, tb.core_srsp_id[c], tb.core_srsp_addr[c], SRSP_GRANTACK);
        if (tb.core_req_valid[c] && tb.core_req_ready[c])
          gack_see(GACK_REQ, c, tb.core_req_id[c], tb.core_req_addr[c], int'(tb.core_req_op[c]));
        if (tb.core_rsp_valid[c] && tb.core_rsp_ready[c] && !tb.core_rsp_beat[c] &&
            tb.core_rsp_op[c] != RSP_WBACK)
          gack_see(GACK_BEAT, c, tb.core_rsp_id[c], tb.core_rsp_addr[c], int'(tb.core_rsp_op[c]));
      end
  end

  function automatic int gack_find(gack_kind_e kind, int core, int id, line_addr_t addr, int from);
    for (int i = from < 0 ? 0 : from; i < gack_seen.size(); i++)
    if (gack_seen[i].kind == kind && gack_seen[i].core == core && gack_seen[i].id == id &&
        gack_seen[i].addr == addr)
      return i;
    return -1;
  endfunction

  typedef struct {
    string name;
    int core;
    int id;
    line_addr_t first;
    core_rsp_op_e first_grant;
    follow_t next;
    core_rsp_op_e next_grant;
    int budget;
  } gack_case_t;

  function automatic gack_case_t gack_case(string name, int core, int id, line_addr_t first,
                                           core_rsp_op_e first_grant, follow_e when,
                                           core_req_op_e op, line_addr_t addr,
                                           core_rsp_op_e next_grant);
    gack_case_t item;
    item.name = name;
    item.core = core;
    item.id = id;
    item.first = first;
    item.first_grant = first_grant;
    item.next = '{first, when, op, addr, '0, 0};
    item.next_grant = next_grant;
    item.budget = -1;
    return item;
  endfunction

  function automatic string rsp_name(int op);
    core_rsp_op_e kind;
    kind = core_rsp_op_e'(op);
    return kind.name();
  endfunction

  function automatic int gack_at(int index);
    return index < 0 ? -1 : int'(gack_seen[index].at);
  endfunction

  // one request, and the next on its ID around the first one's GrantAck
  task automatic run_gack_case(gack_case_t item);
    int latency;
    int mark;
    int first_beat;
    int ack;
    int wrong;
    int next_req;
    int next_beat;
    int beats;
    string name;
    name = $sformatf("%s (l1_%0d id %0d)", item.name, item.core, item.id);
    mark = gack_seen.size();
    l1_id_pick[item.core] = item.id;
    l1_follow[item.core].push_back(item.next);
    core_do(item.core, CMD_LOAD, item.first);
    wait_core(item.core);
    l1_id_pick[item.core] = -1;
    wait_quiet();
    expect_that(l1_follow[item.core].size() == 0, {name, ": the follow-on request was not sent"});
    l1_follow[item.core].delete();

    first_beat = gack_find(GACK_BEAT, item.core, item.id, item.first, mark);
    ack = gack_find(GACK_ACK, item.core, item.id, item.first, mark);
    next_req = gack_find(GACK_REQ, item.core, item.id, item.next.addr, first_beat + 1);
    next_beat = gack_find(GACK_BEAT, item.core, item.id, item.next.addr, next_req + 1);
    wrong = item.next.when == FOLLOW_WRONG_ACK ?
        gack_find(GACK_ACK, item.core, item.id, item.next.wrong_addr, mark) : -1;
    beats = 0;
    for (int i = mark; i < gack_seen.size(); i++)
      if (gack_seen[i].kind == GACK_BEAT && gack_seen[i].core == item.core) beats++;
    latency = next_beat >= 0 && ack >= 0 ? gack_at(next_beat) - gack_at(ack) : -1;
    $display("%s: GrantAck at %0d%s, next request at %0d, its first beat at %0d (%s), %0d cycles after the GrantAck",
             name, gack_at(ack), wrong >= 0 ? $sformatf(" (wrong one at %0d)", gack_at(wrong)) : "",
             gack_at(next_req), gack_at(next_beat),
             next_beat >= 0 ? rsp_name(gack_seen[next_beat].op) : "none", latency);

    expect_that(first_beat >= 0 && ack >= 0 && next_req >= 0 && next_beat >= 0, $sformatf(
                "%s: transfers missing, first beat %0d, GrantAck %0d, next request %0d, its beat %0d",
                name, gack_at(first_beat), gack_at(ack), gack_at(next_req), gack_at(next_beat)));
    if (first_beat < 0 || ack < 0 || next_req < 0 || next_beat < 0) return;
    expect_that(beats == 2, $sformatf("%s: %0d responses to two requests", name, beats));
    expect_that(gack_seen[first_beat].op == int'(item.first_grant), $sformatf(
                "%s: first request answered %s, expected %s", name,
                rsp_name(gack_seen[first_beat].op), item.first_grant.name()));
    expect_that(gack_seen[next_beat].op == int'(item.next_grant), $sformatf(
                "%s: next request answered %s, expected %s", name,
                rsp_name(gack_seen[next_beat].op), item.next_grant.name()));
    expect_that(gack_at(next_beat) > gack_at(ack), $sformatf(
                "%s: first beat at %0d, before the GrantAck of its ID at %0d", name,
                gack_at(next_beat), gack_at(ack)));
    if (item.budget >= 0)
      expect_that(latency <= item.budget, $sformatf(
                  "%s: first beat %0d cycles after the request, budget %0d", name, latency,
                  item.budget));
    case (item.next.when)
      FOLLOW_WITH:
      expect_that(gack_at(next_req) == gack_at(ack), $sformatf(
                  "%s: request taken at %0d, its ID's GrantAck at %0d", name, gack_at(next_req),
                  gack_at(ack)));
      FOLLOW_BEFORE:
      expect_that(gack_at(next_req) + 1 == gack_at(ack), $sformatf(
                  "%s: request taken at %0d, its ID's GrantAck at %0d, expected a cycle later", name,
                  gack_at(next_req), gack_at(ack)));
      default: begin
        expect_that(wrong >= 0 && gack_at(next_req) == gack_at(wrong), $sformatf(
                    "%s: request taken at %0d, the wrong GrantAck at %0d", name, gack_at(next_req),
                    gack_at(wrong)));
        expect_that(gack_at(ack) >= gack_at(wrong) + item.next.ack_delay, $sformatf(
                    "%s: right GrantAck at %0d, the wrong one at %0d", name, gack_at(ack),
                    gack_at(wrong)));
      end
    endcase
  endtask

  localparam int GACK_STREAM_LINES = 512;
  localparam int GACK_STREAM_OPS = 300;
  localparam int GACK_LATENCY_BINS = 16;
  localparam int GACK_HIT_BUDGET = 6;

  // Hits of every core, each next request offered with its ID's GrantAck, on all eight IDs of
  // a core or on one. Only requests taken in the GrantAck's cycle are timed.
  task automatic gack_hit_stream(string name, bit one_id);
    stream_mark_t start;
    stream_mark_t stop;
    longint unsigned ack_at[NUM_CORES][1<<TXN_ID_W];
    bit owed[NUM_CORES][1<<TXN_ID_W];
    bit timed[NUM_CORES][1<<TXN_ID_W];
    int histogram[GACK_LATENCY_BINS];
    int with_ack;
    int before_ack;
    int after_ack;
    int samples;
    int requests;
    longint sum;
    int shortest;
    int longest;
    int mark;
    real mean;
    requests = fabric_requests();
    for (int c = 0; c < NUM_CORES; c++) begin
      l1_ops_left[c] = GACK_STREAM_OPS;
      if (one_id) l1_id_pick[c] = (3 * c + 1) % (1 << TXN_ID_W);
    end
    mark = gack_seen.size();
    gack_watch = 1;
    run_stream(longint'(GACK_STREAM_OPS) * NUM_CORES, start, stop);
    wait_quiet();
    gack_watch = 0;
    l1_id_pick = '{default: -1};
    expect_that(fabric_requests() == requests, $sformatf("%s: %0d hits went to the home", name,
                                                         fabric_requests() - requests));

    ack_at = '{default: '0};
    owed = '{default: 0};
    timed = '{default: 0};
    histogram = '{default: 0};
    with_ack = 0;
    before_ack = 0;
    after_ack = 0;
    samples = 0;
    sum = 0;
    shortest = 0;
    longest = 0;
    for (int i = mark; i < gack_seen.size(); i++) begin
      int c;
      int id;
      c  = gack_seen[i].core;
      id = gack_seen[i].id;
      case (gack_seen[i].kind)
        GACK_ACK: begin
          ack_at[c][id] = gack_seen[i].at;
          owed[c][id] = 0;
        end
        GACK_REQ:
        if (owed[c][id]) before_ack++;
        else if (ack_at[c][id] != 0 && ack_at[c][id] == gack_seen[i].at) begin
          timed[c][id] = 1;
          with_ack++;
        end else after_ack++;
        default: begin
          owed[c][id] = 1;
          if (timed[c][id]) begin
            int latency;
            latency = int'(gack_seen[i].at - ack_at[c][id]);
            timed[c][id] = 0;
            samples++;
            sum += latency;
            if (samples == 1 || latency < shortest) shortest = latency;
            if (latency > longest) longest = latency;
            histogram[latency < GACK_LATENCY_BINS ? latency : GACK_LATENCY_BINS - 1]++;
          end
        end
      endcase
    end
    mean = samples == 0 ? 0.0 : real'(sum) / real'(samples);
    $display("%s: %0d requests taken with their ID's GrantAck, %0d before it, %0d later or first on their ID",
             name, with_ack, before_ack, after_ack);
    $display("%s: GrantAck to the first beat of the request taken with it: mean %0.2f, %0d to %0d cycles",
             name, mean, shortest, longest);
    for (int b = 0; b < GACK_LATENCY_BINS; b++)
      if (histogram[b] > 0)
        $display("  %0d%s cycles: %0d", b, b == GACK_LATENCY_BINS - 1 ? " or more" : "", histogram[b]);
    $display("METRIC %s_mean=%0.2f", name, mean);
    $display("METRIC %s_min=%0d", name, shortest);
    $display("METRIC %s_max=%0d", name, longest);
    expect_that(samples == with_ack && with_ack > 0, $sformatf(
                "%s: %0d requests taken with their ID's GrantAck, %0d of them answered", name,
                with_ack, samples));
  endtask

  // A request offered in the cycle of its ID's GrantAck, one cycle before it, or with a
  // GrantAck for a wrong line, on hits, misses and lines of other cores.
  task automatic test_gack_same_cycle();
    line_addr_t shared[$];
    line_addr_t owned[$];
    line_addr_t fresh[$];
    line_addr_t wrong[$];
    line_addr_t held[$];
    line_addr_t stream_lines[$];
    gack_case_t cases[$];
    log_record_t records[$];
    int counts[NUM_ERR_CLASSES];
    int overflow;
    int wrong_acks;
    quiet_channels();
    power_on();

    // lines shared with a remote cluster, owned by the cluster alone, held by no cluster,
    // held in M by a core, and never used
    for (int i = 0; i < 10; i++) begin
      shared.push_back(line_at(i % NUM_BANKS, 80 + i, 'hE00 + i));
      owned.push_back(line_at(i % NUM_BANKS, 100 + i, 'hE20 + i));
      fresh.push_back(line_at(i % NUM_BANKS, 120 + i, 'hE40 + i));
    end
    for (int i = 0; i < 2; i++) begin
      held.push_back(line_at(i, 140 + i, 'hE60 + i));
      wrong.push_back(line_at(i, 150 + i, 'hE70 + i));
    end
    make_shared(shared);
    make_resident(owned, 7);
    core_run(5, CMD_STORE, held[0]);
    core_run(6, CMD_STORE, held[1]);
    core_run(4, CMD_LOAD, owned[1]);
    core_run(2, CMD_LOAD, shared[7]);
    wait_quiet();

    cases.push_back(gack_case("hit, then a hit on another line", 0, 1, shared[0], RSP_DATAS,
                              FOLLOW_WITH, REQ_RDS, shared[1], RSP_DATAS));
    cases[$].budget = GACK_HIT_BUDGET;
    cases.push_back(gack_case("miss, then a hit on another line", 7, 0, fresh[6], RSP_DATAE,
                              FOLLOW_WITH, REQ_RDS, owned[5], RSP_DATAE));
    cases[$].budget = GACK_HIT_BUDGET;
    cases.push_back(gack_case("miss, then a miss on another line", 1, 4, fresh[0], RSP_DATAE,
                              FOLLOW_WITH, REQ_RDS, fresh[1], RSP_DATAE));
    cases.push_back(gack_case("hit, then an Upg of the same line to the home", 2, 6, shared[2],
                              RSP_DATAS, FOLLOW_WITH, REQ_UPG, shared[2], RSP_GRANTX));
    cases.push_back(gack_case("hit, then an Upg of the same line that l1_4 shares", 3, 0, owned[1],
                              RSP_DATAS, FOLLOW_WITH, REQ_UPG, owned[1], RSP_GRANTX));
    cases.push_back(gack_case("miss, then RdX of a line l1_5 holds in M", 4, 2, fresh[2], RSP_DATAE,
                              FOLLOW_WITH, REQ_RDX, held[0], RSP_DATAM));
    cases.push_back(gack_case("hit, then RdS of a line l1_6 holds in M", 5, 7, owned[2], RSP_DATAE,
                              FOLLOW_WITH, REQ_RDS, held[1], RSP_DATAS));
    cases.push_back(gack_case("hit, then RdX of a line l1_2 holds in S", 1, 2, owned[4], RSP_DATAE,
                              FOLLOW_WITH, REQ_RDX, shared[7], RSP_DATAM));
    cases.push_back(gack_case("hit, then a hit a cycle before the GrantAck", 6, 3, shared[3],
                              RSP_DATAS, FOLLOW_BEFORE, REQ_RDS, shared[4], RSP_DATAS));
    cases.push_back(gack_case("miss, then RdX a cycle before the GrantAck", 7, 5, fresh[3],
                              RSP_DATAE, FOLLOW_BEFORE, REQ_RDX, owned[3], RSP_DATAM));
    cases.push_back(gack_case("hit, then an Upg of the same line a cycle before the GrantAck", 2, 1,
                              shared[8], RSP_DATAS, FOLLOW_BEFORE, REQ_UPG, shared[8], RSP_GRANTX));
    cases.push_back(gack_case("hit, then a hit with a GrantAck for a wrong line", 3, 7, shared[5],
                              RSP_DATAS, FOLLOW_WRONG_ACK, REQ_RDS, shared[6], RSP_DATAS));
    cases[$].next.wrong_addr = wrong[0];
    cases[$].next.ack_delay = 30;
    cases.push_back(gack_case("miss, then a miss with a GrantAck for a wrong line", 0, 5, fresh[4],
                              RSP_DATAE, FOLLOW_WRONG_ACK, REQ_RDS, fresh[5], RSP_DATAE));
    cases[$].next.wrong_addr = wrong[1];
    cases[$].next.ack_delay = 45;

    gack_watch = 1;
    wrong_acks = 0;
    foreach (cases[i]) begin
      run_gack_case(cases[i]);
      if (cases[i].next.when == FOLLOW_WRONG_ACK) wrong_acks++;
    end
    gack_watch = 0;

    // the wrong GrantAcks alone are logged, in order
    read_counters(counts);
    for (int c = 0; c < NUM_ERR_CLASSES; c++)
      expect_that(counts[c] == (c == ERRC_CORE ? wrong_acks : 0), $sformatf(
                  "class counters%s, expected %0d core", counts_text(counts), wrong_acks));
    pop_log(records, overflow);
    foreach (records[i]) show_record(records[i]);
    expect_that(records.size() == wrong_acks && overflow == 0, $sformatf(
                "%0d log records and %0d overflow, expected %0d and 0", records.size(), overflow,
                wrong_acks));
    begin
      int k;
      k = 0;
      foreach (cases[i])
      if (cases[i].next.when == FOLLOW_WRONG_ACK) begin
        if (k < records.size())
          expect_that(records[k].syndrome == SYN_GRANTACK_NONE && records[k].source == ERR_SRC_TRACKER
                      && records[k].core == cases[i].core && records[k].msg_type == SRSP_GRANTACK &&
                      records[k].src_node == 0 && records[k].addr == cases[i].next.wrong_addr,
                      $sformatf(
                      "log record %0d: %s source %0d core %0d type %0d node %0d %s, expected SYN_GRANTACK_NONE from the tracker for l1_%0d's GrantAck of %s",
                      k, records[k].syndrome.name(), records[k].source, records[k].core,
                      records[k].msg_type, records[k].src_node, hex_addr(records[k].addr),
                      cases[i].core, hex_addr(cases[i].next.wrong_addr)));
        k++;
      end
    end
    reg_write(REG_CNT_CLEAR, 32'h1FF);

    // hit streams
    spread_lines(GACK_STREAM_LINES, 'hC00, stream_lines);
    share_lines(stream_lines);
    pool = stream_lines;
    stream_pick = PICK_POOL;
    gack_hit_stream("gack_hit_stream_8_ids", 0);
    gack_hit_stream("gack_hit_stream_1_id", 1);
  endtask
