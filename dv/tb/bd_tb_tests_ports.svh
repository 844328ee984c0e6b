  // cycles are those of the edges that sample each event, so a transfer and a
  // ready or register value compare directly

  // first edge with a core REQ port ready since the last cache reset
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
    bag[HOME_NODE][VNET_RSP] = bag[HOME_NODE][VNET_RSP].find(item) with (
        item.hdr.msg_type != MSG_CLRESET);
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
