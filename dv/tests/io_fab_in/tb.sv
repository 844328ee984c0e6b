module tb;
  import bd_pkg::*;
  import bd_unit_pkg::*;

  localparam int CYCLES = 8000;
  localparam cluster_t OWN_CLUSTER = 3'd2;
  localparam int PORT_FWD = 0;
  localparam int PORT_RSP = 1;
  localparam int PORT_DAT = 2;
  localparam int NUM_PORTS = 3;
  localparam int NUM_FAULTS = 8;

  // faults the generator can plant
  typedef enum int {
    F_NONE,
    F_CRC,
    F_TYPE,
    F_VNET,
    F_DST,
    F_SRC,
    F_EPOCH,
    F_CLUSTER
  } fault_e;

  typedef struct {
    fab_hdr_t hdr;
    line_t data;
    logic poison;
    logic [31:0] crc;
    syndrome_e verdict;
  } rx_msg_t;

  logic clk;
  logic rst_n;

  initial run_clock(clk);

  bd_init_if init ();
  bd_cfg_if cfg ();
  bd_fab_rx_if to_fwd ();
  bd_fab_rx_if to_rac_rsp ();
  bd_fab_rx_if to_rac_dat ();
  bd_fab_rx_if dat_port ();
  bd_fab_rx_if to_wbb ();
  bd_fab_rx_if to_ctl ();
  bd_err_if err_fwd ();
  bd_err_if err_rsp ();
  bd_err_if err_dat ();

  logic [NUM_PORTS-1:0] in_valid;
  logic [NUM_PORTS-1:0] in_ready;
  logic [FAB_MSG_W-1:0] fwd_msg;
  logic [FAB_MSG_W-1:0] rsp_msg;
  logic [FAB_DAT_W-1:0] dat_msg;
  epoch_t epoch;
  logic fabric_open;

  bd_fab_in dut (
      .clk(clk),
      .rst_n(rst_n),
      .init(init),
      .cfg(cfg),
      .fab_fwd_in_valid(in_valid[PORT_FWD]),
      .fab_fwd_in_ready(in_ready[PORT_FWD]),
      .fab_fwd_in_msg(fwd_msg),
      .fab_rsp_in_valid(in_valid[PORT_RSP]),
      .fab_rsp_in_ready(in_ready[PORT_RSP]),
      .fab_rsp_in_msg(rsp_msg),
      .fab_dat_in_valid(in_valid[PORT_DAT]),
      .fab_dat_in_ready(in_ready[PORT_DAT]),
      .fab_dat_in_msg(dat_msg),
      .to_fwd(to_fwd),
      .to_rac_rsp(to_rac_rsp),
      .to_rac_dat(to_rac_dat),
      .dat_port(dat_port),
      .to_wbb(to_wbb),
      .to_ctl(to_ctl),
      .err_fwd(err_fwd),
      .err_rsp(err_rsp),
      .err_dat(err_dat)
  );

  assign init.sweep_valid = 1'b0;
  assign init.sweep_set = '0;
  assign init.fabric_open = fabric_open;
  assign init.ports_open = fabric_open;
  assign cfg.cluster_id = OWN_CLUSTER;
  assign cfg.epoch = epoch;
  assign cfg.backoff_base = 8'd4;
  assign cfg.esc_threshold = 4'd4;
  assign cfg.ecc_inject_valid = 1'b0;
  assign cfg.ecc_inject_bits = 2'd0;
  assign to_rac_rsp.ready = 1'b1;
  assign to_rac_dat.ready = 1'b1;
  assign to_wbb.ready = 1'b1;
  assign to_ctl.ready = 1'b1;

  logic fwd_ready;
  assign to_fwd.ready = fwd_ready;

  // reference crc, one bit a step
  function automatic logic [31:0] ref_crc(input fab_hdr_t hdr, input line_t data,
                                          input logic poison, input logic with_data);
    logic [31:0] crc;
    logic [FAB_HDR_W-1:0] flat;
    logic bit_in;
    flat = hdr;
    crc  = 32'hffff_ffff;
    for (int i = FAB_HDR_W + (with_data ? LINE_W + 1 : 0) - 1; i >= 0; i--) begin
      if (i >= (with_data ? LINE_W + 1 : 0)) bit_in = flat[i-(with_data?LINE_W+1 : 0)];
      else if (i >= 1) bit_in = data[i-1];
      else bit_in = poison;
      if (crc[31] ^ bit_in) crc = {crc[30:0], 1'b0} ^ 32'h04c1_1db7;
      else crc = {crc[30:0], 1'b0};
    end
    return crc;
  endfunction

  // expected verdict, from the table of inbound checks
  function automatic syndrome_e ref_verdict(input rx_msg_t m, input int port);
    int code;
    int want_vnet;
    int type_vnet;
    logic for_cluster;
    logic [31:0] crc;
    code = int'(m.hdr.msg_type);
    crc  = ref_crc(m.hdr, m.data, m.poison, port == PORT_DAT);
    if (crc !== m.crc) return SYN_CRC;
    if (!(code inside {[1 : 6], [8 : 13], [16 : 19], [24 : 26]})) return SYN_BAD_TYPE;
    want_vnet   = (port == PORT_FWD) ? 1 : (port == PORT_RSP) ? 2 : 3;
    type_vnet   = (code <= 3) ? 0 : (code <= 6) ? 1 : (code >= 24) ? 3 : 2;
    for_cluster = code inside {4, 5, 6, 16, 17, 18, 19, 24};
    if (type_vnet != want_vnet || !for_cluster) return SYN_BAD_VNET;
    if (m.hdr.dst !== {1'b0, OWN_CLUSTER}) return SYN_BAD_DST;
    if (port == PORT_DAT) begin
      if (m.hdr.src > 8 || m.hdr.src == {1'b0, OWN_CLUSTER}) return SYN_BAD_SRC;
    end else if (m.hdr.src != 8) begin
      return SYN_BAD_SRC;
    end
    if (code inside {4, 5, 6, 19}) begin
      if (m.hdr.dst_epoch !== epoch) return SYN_STALE_EPOCH;
    end else if (m.hdr.tag.epoch !== epoch || m.hdr.tag.cluster !== OWN_CLUSTER) begin
      return SYN_STALE_EPOCH;
    end
    return SYN_NONE;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int i = 0; i < LINE_W / 32; i++) line[i*32+:32] = $urandom();
    return line;
  endfunction

  function automatic rx_msg_t make_msg(input int port, input fault_e fault);
    rx_msg_t m;
    int r;
    m.hdr = '0;
    m.hdr.addr = 40'({$urandom(), $urandom()});
    m.hdr.tag = req_tag_t'($urandom());
    m.hdr.seq = 16'($urandom());
    m.hdr.dst_epoch = epoch_t'($urandom());
    m.hdr.dst = {1'b0, OWN_CLUSTER};
    m.hdr.src = HOME_NODE;
    m.data = '0;
    m.poison = 1'b0;
    r = $urandom_range(0, 3);
    case (port)
      PORT_FWD: begin
        m.hdr.msg_type  = (r == 0) ? MSG_FWDGETS : (r == 1) ? MSG_FWDGETX : MSG_INV;
        m.hdr.dst_epoch = epoch;
      end
      PORT_RSP: begin
        m.hdr.msg_type = (r == 0) ? MSG_GRANTX : (r == 1) ? MSG_NACK :
            (r == 2) ? MSG_WBACK : MSG_CLRESETACK;
        if (r == 3) m.hdr.dst_epoch = epoch;
        else begin
          m.hdr.tag.epoch   = epoch;
          m.hdr.tag.cluster = OWN_CLUSTER;
        end
      end
      default: begin
        m.hdr.msg_type = MSG_DATA;
        m.hdr.grant = grant_e'($urandom_range(1, 3));
        m.hdr.tag.epoch = epoch;
        m.hdr.tag.cluster = OWN_CLUSTER;
        // data from the home or from another cluster that owned the line
        if (r < 2) m.hdr.src = HOME_NODE;
        else m.hdr.src = {1'b0, 3'(OWN_CLUSTER + 3'($urandom_range(1, 7)))};
        m.data   = random_line();
        m.poison = 1'($urandom_range(0, 7) == 0);
      end
    endcase

    case (fault)
      F_TYPE: begin
        int bad[$] = '{0, 7, 14, 15, 20, 21, 22, 23, 27, 28, 29, 30, 31};
        m.hdr.msg_type = msg_type_e'(bad[$urandom_range(0, bad.size()-1)]);
      end
      F_VNET: begin
        msg_type_e wrong[$];
        if (port == PORT_FWD)
          wrong = '{MSG_GETS, MSG_UPG, MSG_GRANTX, MSG_DATA, MSG_UNBLOCK, MSG_PUTM};
        else if (port == PORT_RSP)
          wrong = '{
              MSG_UNBLOCK,
              MSG_FWDACK,
              MSG_SHACK,
              MSG_INVACK,
              MSG_NACKSD,
              MSG_CLRESET,
              MSG_FWDGETS,
              MSG_DATA,
              MSG_GETX
          };
        else wrong = '{MSG_SHWB, MSG_PUTM, MSG_GRANTX, MSG_INV, MSG_GETS};
        m.hdr.msg_type = wrong[$urandom_range(0, wrong.size()-1)];
      end
      F_DST: begin
        node_t d;
        do d = node_t'($urandom()); while (d == {1'b0, OWN_CLUSTER});
        m.hdr.dst = d;
      end
      F_SRC: begin
        if (port == PORT_DAT)
          m.hdr.src = ($urandom_range(
              0, 1
          ) == 0) ? {1'b0, OWN_CLUSTER} : node_t'($urandom_range(
              9, 15
          ));
        else m.hdr.src = node_t'($urandom_range(0, 7));
      end
      F_EPOCH: begin
        if (m.hdr.msg_type inside {MSG_FWDGETS, MSG_FWDGETX, MSG_INV, MSG_CLRESETACK})
          m.hdr.dst_epoch = epoch + epoch_t'($urandom_range(1, 3));
        else m.hdr.tag.epoch = epoch + epoch_t'($urandom_range(1, 3));
      end
      F_CLUSTER: begin
        m.hdr.tag.cluster = OWN_CLUSTER + cluster_t'($urandom_range(1, 7));
      end
      default: ;
    endcase

    m.crc = ref_crc(m.hdr, m.data, m.poison, port == PORT_DAT);
    if (fault == F_CRC) begin
      int pos;
      r = $urandom_range(0, 2);
      if (r == 0) begin
        pos = $urandom_range(0, 31);
        m.crc[pos] = !m.crc[pos];
      end else if (r == 1 || port != PORT_DAT) begin
        logic [FAB_HDR_W-1:0] flat;
        flat = m.hdr;
        pos = $urandom_range(0, FAB_HDR_W - 1);
        flat[pos] = !flat[pos];
        m.hdr = flat;
      end else begin
        pos = $urandom_range(0, LINE_W - 1);
        m.data[pos] = !m.data[pos];
      end
    end
    m.verdict = ref_verdict(m, port);
    return m;
  endfunction

  rx_msg_t cur[NUM_PORTS];
  rx_msg_t fwd_expect[$];
  rx_msg_t last_rsp;
  rx_msg_t last_dat;
  logic last_rsp_valid;
  logic last_dat_valid;
  int delivered[NUM_PORTS];
  int logged[NUM_PORTS];
  int seen_syndrome[NUM_PORTS][32];
  int phase;
  logic traffic_on;

  task automatic load_port(input int port);
    fault_e   fault;
    fab_msg_t msg;
    fab_dat_t dmsg;
    // a third of the messages carry a fault, sometimes two
    fault = ($urandom_range(0, 2) == 0) ? fault_e'($urandom_range(1, NUM_FAULTS - 1)) : F_NONE;
    cur[port] = make_msg(port, fault);
    if (fault != F_NONE && $urandom_range(0, 4) == 0) begin
      rx_msg_t two;
      fault_e  second;
      second = fault_e'($urandom_range(2, NUM_FAULTS - 1));
      two = make_msg(port, second);
      cur[port].hdr.dst = two.hdr.dst;
      cur[port].hdr.src = two.hdr.src;
      cur[port].crc = ref_crc(cur[port].hdr, cur[port].data, cur[port].poison, port == PORT_DAT);
      cur[port].verdict = ref_verdict(cur[port], port);
    end
    msg.hdr = cur[port].hdr;
    msg.crc = cur[port].crc;
    dmsg.hdr = cur[port].hdr;
    dmsg.data = cur[port].data;
    dmsg.poison = cur[port].poison;
    dmsg.crc = cur[port].crc;
    if (port == PORT_FWD) fwd_msg = msg;
    else if (port == PORT_RSP) rsp_msg = msg;
    else dat_msg = dmsg;
    in_valid[port] = 1'b1;
  endtask

  task automatic check_err(input string name, input err_rec_t rec, input rx_msg_t m,
                           input int port);
    if (rec.syndrome !== m.verdict || rec.source !== ERR_SRC_FABRIC ||
        rec.msg_type !== 5'(m.hdr.msg_type) || rec.src_node !== m.hdr.src ||
        rec.addr !== m.hdr.addr)
      fail($sformatf("%s: log record %p, expected syndrome %s for %p", name, rec, m.verdict.name(), m.hdr));
    logged[port]++;
    seen_syndrome[port][int'(m.verdict)]++;
  endtask

  task automatic check_rx(input string name, input logic valid, input fab_hdr_t hdr,
                          input logic want, input rx_msg_t m);
    if (valid !== want) fail($sformatf("%s valid %b, expected %b (%p)", name, valid, want, m.hdr));
    if (want && hdr !== m.hdr) fail($sformatf("%s header %p, expected %p", name, hdr, m.hdr));
  endtask

  task automatic cycle();
    logic [NUM_PORTS-1:0] took;
    msg_type_e t;
    fab_dat_t port_dat;

    @(negedge clk);
    took = in_valid & in_ready;
    port_dat = fab_dat_t'(dat_msg);

    // the RAC sees every DAT message in the cycle it is on the port, before any check
    if (dat_port.valid !== (in_valid[PORT_DAT] && fabric_open))
      fail($sformatf("dat_port valid %b with the port valid %b", dat_port.valid, in_valid[PORT_DAT]));
    if (dat_port.valid && dat_port.hdr !== port_dat.hdr)
      fail("dat_port header differs from the port's");
    if (!fabric_open && in_ready != '0) fail("port ready while the fabric side is closed");
    if (fabric_open && rst_n && (!in_ready[PORT_RSP] || !in_ready[PORT_DAT]))
      fail("rsp or dat port not ready while open");

    // rsp and dat: exactly one cycle after the handshake
    t = last_rsp.hdr.msg_type;
    check_rx("to_rac_rsp", to_rac_rsp.valid, to_rac_rsp.hdr,
             last_rsp_valid && last_rsp.verdict == SYN_NONE && (t == MSG_GRANTX || t == MSG_NACK),
             last_rsp);
    check_rx("to_wbb", to_wbb.valid, to_wbb.hdr,
             last_rsp_valid && last_rsp.verdict == SYN_NONE && t == MSG_WBACK, last_rsp);
    check_rx("to_ctl", to_ctl.valid, to_ctl.hdr,
             last_rsp_valid && last_rsp.verdict == SYN_NONE && t == MSG_CLRESETACK, last_rsp);
    if (err_rsp.valid !== (last_rsp_valid && last_rsp.verdict != SYN_NONE))
      fail($sformatf("err_rsp valid %b for %p", err_rsp.valid, last_rsp.hdr));
    if (err_rsp.valid) check_err("err_rsp", err_rsp.rec, last_rsp, PORT_RSP);
    if (last_rsp_valid && last_rsp.verdict == SYN_NONE) delivered[PORT_RSP]++;

    check_rx("to_rac_dat", to_rac_dat.valid, to_rac_dat.hdr,
             last_dat_valid && last_dat.verdict == SYN_NONE, last_dat);
    if (to_rac_dat.valid && (to_rac_dat.data !== last_dat.data ||
                             to_rac_dat.poison !== last_dat.poison))
      fail("to_rac_dat payload differs");
    if (err_dat.valid !== (last_dat_valid && last_dat.verdict != SYN_NONE))
      fail($sformatf("err_dat valid %b for %p", err_dat.valid, last_dat.hdr));
    if (err_dat.valid) check_err("err_dat", err_dat.rec, last_dat, PORT_DAT);
    if (to_rac_dat.valid) delivered[PORT_DAT]++;

    // fwd: in order, failed ones logged without waiting for the handler
    if (err_fwd.valid && to_fwd.valid) fail("fwd forwarded and logged in one cycle");
    if (err_fwd.valid || (to_fwd.valid && fwd_ready)) begin
      rx_msg_t m;
      if (fwd_expect.size() == 0) fail("fwd output with nothing sent");
      m = fwd_expect.pop_front();
      if (err_fwd.valid) begin
        if (m.verdict == SYN_NONE) fail($sformatf("good forward logged: %p", m.hdr));
        check_err("err_fwd", err_fwd.rec, m, PORT_FWD);
      end else begin
        check_rx("to_fwd", 1'b1, to_fwd.hdr, m.verdict == SYN_NONE, m);
        delivered[PORT_FWD]++;
      end
    end

    last_rsp_valid = took[PORT_RSP];
    last_rsp = cur[PORT_RSP];
    last_dat_valid = took[PORT_DAT];
    last_dat = cur[PORT_DAT];
    if (took[PORT_FWD]) fwd_expect.push_back(cur[PORT_FWD]);

    @(posedge clk);
    #1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (took[p]) in_valid[p] = 1'b0;
      if (!in_valid[p] && traffic_on && $urandom_range(0, 4) != 0) load_port(p);
    end
    case (phase)
      0: fwd_ready = 1'b1;
      1: fwd_ready = 1'($urandom_range(0, 1));
      2: fwd_ready = ($urandom_range(0, 29) == 0);
      default: fwd_ready = 1'b0;
    endcase
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    fabric_open = 1'b0;
    in_valid = '0;
    fwd_expect.delete();
    last_rsp_valid = 1'b0;
    last_dat_valid = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // a cache reset: the ports stay shut for a while with traffic offered, the epoch moves on
  task automatic reset_and_open();
    do_reset(3);
    epoch = epoch + 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) load_port(p);
    repeat (20) cycle();
    fabric_open = 1'b1;
  endtask

  initial begin
    epoch = 2'd3;
    phase = 0;
    fwd_ready = 1'b1;
    traffic_on = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      delivered[p] = 0;
      logged[p] = 0;
      for (int s = 0; s < 32; s++) seen_syndrome[p][s] = 0;
    end
    last_rsp = make_msg(PORT_RSP, F_NONE);
    last_dat = make_msg(PORT_DAT, F_NONE);
    reset_and_open();

    for (int i = 0; i < CYCLES; i++) begin
      phase = (i / 400) % 4;
      cycle();
      if (i == CYCLES / 3 || i == 2 * CYCLES / 3) reset_and_open();
    end

    // a message of the old epoch after a reset is stale
    traffic_on = 1'b0;
    phase = 0;
    repeat (10) cycle();

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 1; s <= 6; s++) begin
        if (seen_syndrome[p][s] == 0) fail($sformatf("port %0d never logged syndrome %0d", p, s));
      end
      if (delivered[p] < 500) fail($sformatf("port %0d delivered only %0d", p, delivered[p]));
    end
    finish("io_fab_in", $sformatf("delivered %0d/%0d/%0d, logged %0d/%0d/%0d", delivered[0],
                                  delivered[1], delivered[2], logged[0], logged[1], logged[2]));
  end

endmodule
