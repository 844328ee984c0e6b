module tb;
  import bd_pkg::*;
  import bd_unit_pkg::*;

  localparam int NUM_SRC = 6;
  localparam int NUM_VNET_PORTS = 3;
  localparam int CYCLES = 6000;
  localparam cluster_t OWN_CLUSTER = 3'd5;

  typedef struct {
    fab_hdr_t hdr;
    line_t data;
    logic poison;
  } tx_msg_t;

  logic clk;
  logic rst_n;

  initial run_clock(clk);

  bd_cfg_if cfg ();
  bd_fab_tx_if src_if[NUM_SRC] ();
  bd_line_hold_if hold ();

  logic [NUM_SRC-1:0] src_valid;
  logic [NUM_SRC-1:0] src_ready;
  fab_hdr_t src_hdr[NUM_SRC];
  line_t src_data[NUM_SRC];
  logic src_poison[NUM_SRC];

  for (genvar i = 0; i < NUM_SRC; i++) begin : g_src
    assign src_if[i].valid = src_valid[i];
    assign src_if[i].hdr = src_hdr[i];
    assign src_if[i].data = src_data[i];
    assign src_if[i].poison = src_poison[i];
    assign src_ready[i] = src_if[i].ready;
  end

  logic [NUM_VNET_PORTS-1:0] out_valid;
  logic [NUM_VNET_PORTS-1:0] out_ready;
  logic [FAB_MSG_W-1:0] req_msg;
  logic [FAB_MSG_W-1:0] rsp_msg;
  logic [FAB_DAT_W-1:0] dat_msg;

  bd_fab_out dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .rac_req(src_if[0]),
      .rac_rsp(src_if[1]),
      .fwd_rsp(src_if[2]),
      .ctl_rsp(src_if[3]),
      .fwd_dat(src_if[4]),
      .wbb_dat(src_if[5]),
      .hold(hold),
      .fab_req_out_valid(out_valid[0]),
      .fab_req_out_ready(out_ready[0]),
      .fab_req_out_msg(req_msg),
      .fab_rsp_out_valid(out_valid[1]),
      .fab_rsp_out_ready(out_ready[1]),
      .fab_rsp_out_msg(rsp_msg),
      .fab_dat_out_valid(out_valid[2]),
      .fab_dat_out_ready(out_ready[2]),
      .fab_dat_out_msg(dat_msg)
  );

  assign cfg.cluster_id = OWN_CLUSTER;
  assign cfg.epoch = 2'd1;
  assign cfg.backoff_base = 8'd4;
  assign cfg.esc_threshold = 4'd4;
  assign cfg.ecc_inject_valid = 1'b0;
  assign cfg.ecc_inject_bits = 2'd0;

  // reference crc, one bit a step
  function automatic logic [31:0] ref_crc_bits(input logic bits[], input int n);
    logic [31:0] crc;
    crc = 32'hffff_ffff;
    for (int i = 0; i < n; i++) begin
      if (crc[31] ^ bits[i]) crc = {crc[30:0], 1'b0} ^ 32'h04c1_1db7;
      else crc = {crc[30:0], 1'b0};
    end
    return crc;
  endfunction

  function automatic logic [31:0] ref_crc_hdr(input fab_hdr_t hdr);
    logic bits[];
    logic [FAB_HDR_W-1:0] flat;
    flat = hdr;
    bits = new[FAB_HDR_W];
    for (int i = 0; i < FAB_HDR_W; i++) bits[i] = flat[FAB_HDR_W-1-i];
    return ref_crc_bits(bits, FAB_HDR_W);
  endfunction

  function automatic logic [31:0] ref_crc_dat(input fab_hdr_t hdr, input line_t data,
                                              input logic poison);
    logic bits[];
    logic [FAB_HDR_W-1:0] flat;
    flat = hdr;
    bits = new[FAB_HDR_W + LINE_W + 1];
    for (int i = 0; i < FAB_HDR_W; i++) bits[i] = flat[FAB_HDR_W-1-i];
    for (int i = 0; i < LINE_W; i++) bits[FAB_HDR_W+i] = data[LINE_W-1-i];
    bits[FAB_HDR_W+LINE_W] = poison;
    return ref_crc_bits(bits, FAB_HDR_W + LINE_W + 1);
  endfunction

  // catalogue check value of CRC-32/MPEG-2 for "123456789"
  task automatic crc_self_test();
    logic  bits [];
    string text;
    text = "123456789";
    bits = new[72];
    for (int c = 0; c < 9; c++) for (int b = 0; b < 8; b++) bits[c*8+b] = text[c][7-b];
    if (ref_crc_bits(bits, 72) !== 32'h0376_e6e7) fail("reference crc self test failed");
  endtask

  function automatic int src_vnet_port(input int src);
    case (src)
      0: return 0;
      1, 2, 3: return 1;
      default: return 2;
    endcase
  endfunction

  function automatic msg_type_e pick_type(input int src);
    int r;
    r = $urandom_range(0, 3);
    case (src)
      0: return (r == 0) ? MSG_GETS : (r == 1) ? MSG_GETX : MSG_UPG;
      1: return MSG_UNBLOCK;
      2: return (r == 0) ? MSG_FWDACK : (r == 1) ? MSG_SHACK : (r == 2) ? MSG_INVACK : MSG_NACKSD;
      3: return MSG_CLRESET;
      4: return (r < 2) ? MSG_DATA : MSG_SHWB;
      default: return MSG_PUTM;
    endcase
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int i = 0; i < LINE_W / 32; i++) line[i*32+:32] = $urandom();
    return line;
  endfunction

  tx_msg_t expect_q[NUM_SRC][$];
  int unsigned seq_count[NUM_SRC];
  int wait_count[NUM_SRC];
  int sent[NUM_SRC];
  int received;
  int max_wait;
  int fwd_dat_taken;
  int fwd_dat_left;
  int fwd_rsp_marks[$];
  int fwd_held;
  int phase;
  logic generate_on;
  logic req_next_due = 1'b0;
  int req_direct = 0;

  // A few lines shared by requests, DAT messages and Unblocks. The RAC model
  // covers a line from a few cycles before its Unblock is offered until the
  // cycle it is taken, and plans one only while nothing else about the line is
  // offered or inside, as the fills guarantee.
  localparam int POOL = 4;
  localparam int POOL_PERCENT = 30;
  line_addr_t pool_addr[POOL];
  int line_msgs[POOL];
  int ub_pending[POOL];
  int plan_line = -1;
  int plan_wait;
  int offered_line = -1;
  int met_in_rac;
  int met_inside;
  int ctl_passed;

  function automatic int pool_index(input line_addr_t addr);
    for (int i = 0; i < POOL; i++) if (pool_addr[i] == addr) return i;
    return -1;
  endfunction

  function automatic logic rac_covers(input line_addr_t addr);
    int i;
    i = pool_index(addr);
    return i >= 0 && (plan_line == i || offered_line == i);
  endfunction

  task automatic new_message(input int src, input int line = -1);
    fab_hdr_t hdr;
    hdr = '0;
    hdr.msg_type = pick_type(src);
    hdr.src = node_t'($urandom());
    hdr.dst = HOME_NODE;
    hdr.addr = 40'({$urandom(), $urandom()});
    if ((src == 0 || src >= 4) && $urandom_range(99) < POOL_PERCENT)
      line = $urandom_range(POOL - 1);
    if (line >= 0) begin
      hdr.addr = pool_addr[line];
      if (src != 1) line_msgs[line]++;
    end
    if (src == 1) offered_line = line;
    hdr.tag = req_tag_t'($urandom());
    hdr.seq = {3'(src), 13'(seq_count[src])};
    hdr.dst_epoch = epoch_t'($urandom());
    hdr.grant = grant_e'($urandom());
    hdr.dirty = 1'($urandom());
    seq_count[src]++;
    src_hdr[src] = hdr;
    src_data[src] = (src >= 4) ? random_line() : '0;
    src_poison[src] = (src >= 4) ? 1'($urandom_range(0, 7) == 0) : 1'b0;
    src_valid[src] = 1'b1;
  endtask

  task automatic check_output(input int port, input fab_hdr_t hdr, input line_t data,
                              input logic poison, input logic [31:0] crc);
    int src;
    tx_msg_t exp;
    fab_hdr_t exp_hdr;
    src = int'(hdr.seq[15:13]);
    if (src >= NUM_SRC || src_vnet_port(src) != port)
      fail($sformatf("port %0d carried a message of source %0d", port, src));
    if (expect_q[src].size() == 0)
      fail($sformatf("port %0d: message from source %0d not sent", port, src));
    exp = expect_q[src].pop_front();
    exp_hdr = exp.hdr;
    if (pool_index(hdr.addr) >= 0) begin
      int line;
      line = pool_index(hdr.addr);
      if (port == 1) begin
        ub_pending[line]--;
      end else begin
        if (ub_pending[line] != 0)
          fail($sformatf("port %0d: message about line %0d left ahead of its Unblock", port, line));
        line_msgs[line]--;
      end
    end
    exp_hdr.src = {1'b0, OWN_CLUSTER};
    if (hdr !== exp_hdr)
      fail($sformatf("port %0d src %0d header %h, expected %h", port, src, hdr, exp_hdr));
    if (port == 2) begin
      if (data !== exp.data || poison !== exp.poison)
        fail($sformatf("dat payload mismatch from source %0d", src));
      if (crc !== ref_crc_dat(exp_hdr, exp.data, exp.poison))
        fail($sformatf("dat crc %h, expected %h", crc, ref_crc_dat(exp_hdr, exp.data, exp.poison)));
    end else if (crc !== ref_crc_hdr(exp_hdr)) begin
      fail($sformatf("port %0d crc %h, expected %h", port, crc, ref_crc_hdr(exp_hdr)));
    end
    received++;
  endtask

  // ready patterns: always, random, long stalls
  function automatic logic pick_ready(input int port);
    case (phase)
      0: return 1'b1;
      1: return 1'($urandom_range(0, 1));
      2: return ($urandom_range(0, 39) == 0);
      3: return (port == 1) ? 1'b0 : 1'b1;
      default: return (port == 2) ? ($urandom_range(0, 15) == 0) : 1'b1;
    endcase
  endfunction

  task automatic cycle();
    fab_msg_t rmsg;
    fab_dat_t dmsg;
    logic [NUM_SRC-1:0] took;
    int fwd_dat_inside;
    int req_inside;

    @(negedge clk);
    took = src_valid & src_ready;
    fwd_dat_inside = expect_q[4].size();

    // a request that finds nothing ahead of it is on the port in the next cycle,
    // unless an Unblock of its line is still to leave
    if (req_next_due && !out_valid[0]) fail("request not on the port a cycle after its offer");
    req_inside = expect_q[0].size() - int'(out_valid[0] && out_ready[0]);
    req_next_due = took[0] && req_inside == 0 &&
        !(pool_index(src_hdr[0].addr) >= 0 && ub_pending[pool_index(src_hdr[0].addr)] != 0);
    if (req_next_due) req_direct++;

    // the ClusterReset is taken only in the cycle it leaves the port
    rmsg = fab_msg_t'(rsp_msg);
    if (took[3] && !(out_valid[1] && out_ready[1] && rmsg.hdr.seq[15:13] == 3'd3))
      fail("ClusterReset taken before it left the port");
    if (src_valid[3] && !took[3] && out_valid[1] && out_ready[1]) begin
      ctl_passed++;
      if (ctl_passed > 4) fail($sformatf("ClusterReset waited behind %0d messages", ctl_passed));
    end

    // messages about a line whose Unblock is still to leave
    for (int i = 0; i < POOL; i++) begin
      if (ub_pending[i] != 0 && line_msgs[i] != 0) begin
        if (plan_line == i || offered_line == i) met_in_rac++;
        else met_inside++;
      end
    end
    if (took[1]) offered_line = -1;

    // A forward's answer to the home enters only while no DAT message of the forward handler
    // is inside, and leaves only after every such message taken before it.
    if (took[2]) begin
      if (fwd_dat_inside != 0)
        fail($sformatf("forward answer taken with %0d forward DAT messages inside", fwd_dat_inside));
      fwd_rsp_marks.push_back(fwd_dat_taken);
    end
    fwd_dat_taken += int'(took[4]);

    // fairness: a waiting source sees at most the other sources of its vnet go first
    for (int s = 0; s < NUM_SRC; s++) begin
      // the forward answer may be held while forward DAT is inside, and counts from the drain
      if (s == 3) begin
        continue;
      end else if (s == 2 && src_valid[s] && !src_ready[s] && fwd_dat_inside != 0) begin
        if (took[1] || took[3]) fwd_held++;
        wait_count[s] = 0;
      end else if (src_valid[s] && !src_ready[s]) begin
        for (int o = 0; o < NUM_SRC; o++) begin
          if (o != s && took[o] && src_vnet_port(o) == src_vnet_port(s)) wait_count[s]++;
        end
        if (wait_count[s] > max_wait) max_wait = wait_count[s];
        if (wait_count[s] > 2) fail($sformatf("source %0d passed over %0d times", s, wait_count[s]));
      end
    end

    for (int s = 0; s < NUM_SRC; s++) begin
      if (took[s]) begin
        tx_msg_t m;
        m.hdr = src_hdr[s];
        m.data = src_data[s];
        m.poison = src_poison[s];
        expect_q[s].push_back(m);
        sent[s]++;
        wait_count[s] = 0;
        if (s == 3) ctl_passed = 0;
      end
    end

    if (out_valid[0] && out_ready[0]) begin
      rmsg = fab_msg_t'(req_msg);
      check_output(0, rmsg.hdr, '0, 1'b0, rmsg.crc);
    end
    if (out_valid[1] && out_ready[1]) begin
      rmsg = fab_msg_t'(rsp_msg);
      if (rmsg.hdr.seq[15:13] == 3'd2) begin
        int mark;
        if (fwd_rsp_marks.size() == 0) fail("forward answer left without entering");
        mark = fwd_rsp_marks.pop_front();
        if (fwd_dat_left < mark)
          fail($sformatf("forward answer left with %0d earlier forward DAT messages inside", mark - fwd_dat_left));
      end
      check_output(1, rmsg.hdr, '0, 1'b0, rmsg.crc);
    end
    if (out_valid[2] && out_ready[2]) begin
      dmsg = fab_dat_t'(dat_msg);
      if (dmsg.hdr.seq[15:13] == 3'd4) fwd_dat_left++;
      check_output(2, dmsg.hdr, dmsg.data, dmsg.poison, dmsg.crc);
    end

    @(posedge clk);
    #1;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (took[s]) src_valid[s] = 1'b0;
      if (s == 1) next_unblock();
      else if (!src_valid[s] && generate_on && rst_n && $urandom_range(0, 3) != 0) new_message(s);
    end
    for (int p = 0; p < NUM_VNET_PORTS; p++) out_ready[p] = pick_ready(p);
    hold.req_hold = rac_covers(hold.req_addr);
    hold.dat_hold = rac_covers(hold.dat_addr);
  endtask

  // Unblocks: a planned one for a pool line once its wait is over, else a random line
  task automatic next_unblock();
    if (src_valid[1] || !generate_on || !rst_n) return;
    if (plan_line >= 0) begin
      if (plan_wait > 0) begin
        plan_wait--;
      end else begin
        new_message(1, plan_line);
        plan_line = -1;
      end
    end else if ($urandom_range(0, 1) == 0) begin
      int line;
      line = $urandom_range(POOL - 1);
      if (line_msgs[line] == 0) begin
        plan_line = line;
        plan_wait = $urandom_range(0, 6);
        ub_pending[line]++;
      end
    end else if ($urandom_range(0, 3) != 0) begin
      new_message(1);
    end
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    src_valid = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      expect_q[s].delete();
      wait_count[s] = 0;
    end
    fwd_rsp_marks.delete();
    fwd_dat_taken = 0;
    fwd_dat_left  = 0;
    req_next_due  = 1'b0;
    for (int i = 0; i < POOL; i++) begin
      line_msgs[i]  = 0;
      ub_pending[i] = 0;
    end
    plan_line = -1;
    offered_line = -1;
    ctl_passed = 0;
    hold.req_hold = 1'b0;
    hold.dat_hold = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  initial begin
    crc_self_test();
    for (int i = 0; i < POOL; i++) pool_addr[i] = line_addr_t'({$urandom(), $urandom()});
    met_in_rac = 0;
    met_inside = 0;
    received = 0;
    max_wait = 0;
    fwd_held = 0;
    generate_on = 1'b1;
    phase = 0;
    out_ready = '1;
    for (int s = 0; s < NUM_SRC; s++) begin
      seq_count[s] = 0;
      sent[s] = 0;
      src_hdr[s] = '0;
      src_data[s] = '0;
      src_poison[s] = 1'b0;
    end
    do_reset(4);

    // every source at once: first cycle after reset, then each ready pattern
    for (int s = 0; s < NUM_SRC; s++) new_message(s);
    for (int i = 0; i < CYCLES; i++) begin
      phase = (i / 500) % 5;
      cycle();
      if (i == CYCLES / 2) begin
        do_reset(3);
        for (int s = 0; s < NUM_SRC; s++) new_message(s);
      end
    end

    // drain
    generate_on = 1'b0;
    phase = 0;
    for (int i = 0; i < 200; i++) cycle();
    for (int s = 0; s < NUM_SRC; s++) begin
      if (src_valid[s] || expect_q[s].size() != 0)
        fail($sformatf("source %0d: %0d messages never left", s, expect_q[s].size()));
      if (sent[s] < 200) fail($sformatf("source %0d sent only %0d messages", s, sent[s]));
    end
    if (max_wait != 2) fail($sformatf("three-way contention never seen (max wait %0d)", max_wait));
    if (fwd_held == 0) fail("forward answer never held behind DAT");
    if (req_direct == 0) fail("no request went straight to the port register");
    if (met_in_rac < 100 || met_inside < 100)
      fail($sformatf(
           "too few messages met a due Unblock (%0d in the RAC, %0d inside)", met_in_rac, met_inside
           ));
    finish("io_fab_out", $sformatf(
           "%0d messages checked, longest wait %0d, forward answer held %0d, Unblock due %0d and %0d",
           received, max_wait, fwd_held, met_in_rac, met_inside));
  end

endmodule
