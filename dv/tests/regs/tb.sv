// checks compare values of many widths through one 64-bit task
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module tb;
  import bd_pkg::*;
  import bd_unit_pkg::*;

  import "DPI-C" function int hdr_num_regs();
  import "DPI-C" function int hdr_reg(
    input int index,
    input int what
  );
  import "DPI-C" function int hdr_value(input string name);

  localparam int NUM_ERR_SRC = 4;
  localparam int CNT_MAX = 32'h0000_ffff;
  localparam int ACK_TIMEOUT = 4096;
  localparam int ACCESS_RO = 0;
  localparam int ACCESS_RW = 1;
  localparam int ACCESS_W1C = 2;
  localparam int ACCESS_WO = 3;

  logic clk;
  logic apb_rst_n;
  logic rst_n;
  logic por_n;
  cluster_t cluster_id;
  epoch_t epoch;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic [NUM_ERR_SRC-1:0] err_valid;
  err_rec_t [NUM_ERR_SRC-1:0] err_rec;
  logic [NUM_ERR_SRC-1:1] stim_valid;
  err_rec_t [NUM_ERR_SRC-1:1] stim_rec;

  bd_init_if init ();
  bd_cfg_if cfg ();
  bd_fab_tx_if tx ();
  bd_fab_rx_if rx ();
  bd_err_if reset_err ();

  bd_reset_ctl u_reset_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .por_n(por_n),
      .cluster_id(cluster_id),
      .epoch(epoch),
      .init(init.ctl),
      .rsp_out(tx.src),
      .rsp_in(rx.dst),
      .err(reset_err.src)
  );

  bd_regs #(
      .NUM_ERR_SRC(NUM_ERR_SRC)
  ) u_regs (
      .clk(clk),
      .apb_rst_n(apb_rst_n),
      .apb_psel(psel),
      .apb_penable(penable),
      .apb_pwrite(pwrite),
      .apb_paddr(paddr),
      .apb_pwdata(pwdata),
      .apb_prdata(prdata),
      .apb_pready(pready),
      .apb_pslverr(pslverr),
      .cluster_id(cluster_id),
      .epoch(epoch),
      .init(init.user),
      .cfg(cfg.regs),
      .err_valid(err_valid),
      .err_rec(err_rec),
      .irq(irq)
  );

  assign err_valid = {stim_valid, reset_err.valid};
  assign err_rec   = {stim_rec, reset_err.rec};

  initial run_clock(clk);

  int checks;

  task automatic expect_equal(input string what, input longint got, input longint want);
    checks++;
    if (got != want) fail($sformatf("%s: got %0h, expected %0h", what, got, want));
  endtask

  // header values by name
  function automatic int hv(input string name);
    int value;
    value = hdr_value(name);
    if (value == 32'hdead_0000) begin
      $display("FAIL: header has no %s", name);
      $fatal(1, "regs test failed");
    end
    return value;
  endfunction

  function automatic int field_get(input string field, input int word);
    return (word & hv({field, "_MASK"})) >>> hv({field, "_SHIFT"});
  endfunction

  function automatic int field_put(input string field, input int value);
    return (value << hv({field, "_SHIFT"})) & hv({field, "_MASK"});
  endfunction

  // reference model of the log, counters and interrupt
  err_rec_t model_log[$];
  int model_count[NUM_ERR_CLASSES];
  int model_overflow;
  logic [NUM_ERR_CLASSES-1:0] model_irq;
  logic [NUM_ERR_CLASSES-1:0] model_enable;
  logic model_log_en;
  int reports_seen;

  function automatic int ref_class(input syndrome_e syndrome);
    case (syndrome)
      SYN_CRC: return hv("CLASS_INTEGRITY");
      SYN_BAD_TYPE, SYN_BAD_VNET, SYN_BAD_DST, SYN_BAD_SRC: return hv("CLASS_FORMAT");
      SYN_STALE_EPOCH, SYN_STALE_TAG: return hv("CLASS_STALE");
      SYN_SEQ_WINDOW, SYN_SEQ_REPLAY: return hv("CLASS_REPLAY");
      SYN_NO_ENTRY, SYN_ADDR_MISMATCH, SYN_UNEXPECTED, SYN_FWD_ILLEGAL: return hv("CLASS_PROTOCOL");
      SYN_ECC_CORRECTED: return hv("CLASS_ECC_CORR");
      SYN_ECC_UNCORRECTED: return hv("CLASS_ECC_UNCORR");
      default: return hv("CLASS_CORE");
    endcase
  endfunction

  function automatic int saturate(input int value);
    return (value > CNT_MAX) ? CNT_MAX : value;
  endfunction

  function automatic void model_reset();
    model_log.delete();
    for (int c = 0; c < NUM_ERR_CLASSES; c++) model_count[c] = 0;
    model_overflow = 0;
    model_irq = '0;
    model_enable = '0;
    model_log_en = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!apb_rst_n) begin
      model_reset();
    end else begin
      logic write;
      int offset;
      int data;
      int reports;
      int class_reports[NUM_ERR_CLASSES];
      logic [NUM_ERR_CLASSES-1:0] seen;
      logic [NUM_ERR_CLASSES-1:0] irq_clear;
      logic pop;
      logic pushed;

      write = psel && penable && pwrite;
      offset = int'(paddr);
      data = int'(pwdata);

      reports = 0;
      seen = '0;
      for (int c = 0; c < NUM_ERR_CLASSES; c++) class_reports[c] = 0;
      for (int s = 0; s < NUM_ERR_SRC; s++) begin
        if (err_valid[s]) begin
          reports++;
          class_reports[ref_class(err_rec[s].syndrome)]++;
          seen[ref_class(err_rec[s].syndrome)] = 1'b1;
        end
      end
      reports_seen += reports;

      // counters, a clear restarts from this cycle's reports
      for (int c = 0; c < NUM_ERR_CLASSES; c++) begin
        if (write && offset == hv("CNT_CLEAR_OFFSET") && field_get("CNT_CLEAR_CLASS", data) [c])
          model_count[c] = 0;
        model_count[c] = saturate(model_count[c] + class_reports[c]);
      end

      // log
      pop = write && offset == hv("LOG_POP_OFFSET") && field_get("LOG_POP_POP", data) != 0 &&
          model_log.size() > 0;
      pushed = 1'b0;
      if (model_log_en && reports > 0 && (model_log.size() < hv("LOG_DEPTH") || pop)) begin
        pushed = 1'b1;
      end
      if (write && offset == hv("CNT_CLEAR_OFFSET") && field_get("CNT_CLEAR_OVERFLOW", data) != 0)
        model_overflow = 0;
      if (model_log_en) model_overflow = saturate(model_overflow + reports - int'(pushed));
      if (pop) void'(model_log.pop_front());
      // the record of the lowest SOURCE field, of the lowest input among equals
      if (pushed) begin
        int best;
        best = -1;
        for (int s = 0; s < NUM_ERR_SRC; s++) begin
          if (err_valid[s] && (best < 0 || int'(err_rec[s].source) < int'(err_rec[best].source)))
            best = s;
        end
        model_log.push_back(err_rec[best]);
      end

      // interrupt status, a report wins over a clear
      irq_clear = '0;
      if (write && offset == hv("IRQ_STATUS_OFFSET"))
        irq_clear = NUM_ERR_CLASSES'(field_get("IRQ_STATUS_CLASS", data));
      model_irq = (model_irq & ~irq_clear) | seen;

      if (write && offset == hv("IRQ_ENABLE_OFFSET"))
        model_enable = NUM_ERR_CLASSES'(field_get("IRQ_ENABLE_CLASS", data));
      if (write && offset == hv("CTRL_OFFSET")) model_log_en = field_get("CTRL_LOG_EN", data) != 0;
    end
  end

  // interrupt level against the model
  always @(negedge clk) begin
    if (apb_rst_n) begin
      checks++;
      if (irq !== |(model_irq & model_enable))
        fail($sformatf("irq %b, model status %b enable %b", irq, model_irq, model_enable));
    end
  end

  function automatic int model_read(input int offset);
    err_rec_t head;
    int value;
    head  = (model_log.size() > 0) ? model_log[0] : '0;
    value = 0;
    if (offset == hv("LOG_STATUS_OFFSET")) begin
      value = field_put("LOG_STATUS_LEVEL", model_log.size()) |
          field_put("LOG_STATUS_OVERFLOW", model_overflow);
    end else if (offset == hv("LOG_DATA0_OFFSET")) begin
      if (model_log.size() > 0)
        value = field_put(
            "LOG_DATA0_SYNDROME", int'(head.syndrome)
        ) | field_put(
            "LOG_DATA0_SOURCE", int'(head.source)
        ) | field_put(
            "LOG_DATA0_MSG_TYPE", int'(head.msg_type)
        ) | field_put(
            "LOG_DATA0_SRC_NODE", int'(head.src_node)
        ) | field_put(
            "LOG_DATA0_CORE", int'(head.core)
        ) | field_put(
            "LOG_DATA0_VALID", 1
        );
    end else if (offset == hv("LOG_DATA1_OFFSET")) begin
      if (model_log.size() > 0) value = field_put("LOG_DATA1_ADDR_LO", int'(head.addr[31:0]));
    end else if (offset == hv("LOG_DATA2_OFFSET")) begin
      if (model_log.size() > 0) value = field_put("LOG_DATA2_ADDR_HI", int'(head.addr[39:32]));
    end else if (offset == hv("IRQ_STATUS_OFFSET")) begin
      value = field_put("IRQ_STATUS_CLASS", int'(model_irq));
    end else if (offset == hv("IRQ_ENABLE_OFFSET")) begin
      value = field_put("IRQ_ENABLE_CLASS", int'(model_enable));
    end else if (offset == hv("CTRL_OFFSET")) begin
      value = field_put("CTRL_LOG_EN", int'(model_log_en));
    end else begin
      for (int c = 0; c < NUM_ERR_CLASSES; c++)
      if (offset == hv("CNT_BASE") + 4 * c) value = field_put("CNT_COUNT", model_count[c]);
    end
    return value;
  endfunction

  // apb master
  task automatic apb_access(input logic write, input int offset, input int wdata, output int rdata,
                            output logic slverr, input logic check_model);
    int want;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = APB_ADDR_W'(offset);
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      #4;
      rdata  = int'(prdata);
      slverr = pslverr;
      if (check_model && !write) want = model_read(offset);
      if (pready) break;
      @(negedge clk);
    end
    if (check_model && !write) expect_equal($sformatf("read of %03h", offset), rdata, want);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_write(input int offset, input int wdata);
    int   rdata;
    logic slverr;
    apb_access(1'b1, offset, wdata, rdata, slverr, 1'b0);
    expect_equal($sformatf("pslverr on write of %03h", offset), slverr, 0);
  endtask

  task automatic apb_read(input int offset, output int rdata);
    logic slverr;
    apb_access(1'b0, offset, 0, rdata, slverr, 1'b0);
    expect_equal($sformatf("pslverr on read of %03h", offset), slverr, 0);
  endtask

  task automatic apb_check(input int offset);
    int   rdata;
    logic slverr;
    apb_access(1'b0, offset, 0, rdata, slverr, 1'b1);
    expect_equal($sformatf("pslverr on read of %03h", offset), slverr, 0);
  endtask

  // fabric side of the reset controller
  task automatic send_ack(input msg_type_e msg_type, input epoch_t ack_epoch);
    @(negedge clk);
    rx.valid = 1'b1;
    rx.hdr = '0;
    rx.hdr.msg_type = msg_type;
    rx.hdr.src = HOME_NODE;
    rx.hdr.dst = node_t'(cluster_id);
    rx.hdr.dst_epoch = ack_epoch;
    rx.hdr.addr = line_addr_t'({$urandom(), $urandom()});
    forever begin
      #4;
      if (rx.ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    rx.valid = 1'b0;
  endtask

  // follows the sweep from the first cycle after rst_n rises and takes the ClusterReset
  task automatic check_sweep_and_send(input epoch_t want_epoch, input int hold_cycles);
    // the sweep starts in the first cycle that samples rst_n high
    #1;
    for (int s = 0; s < SWEEP_CYCLES; s++) begin
      checks++;
      if (init.sweep_valid !== 1'b1 || init.sweep_set !== set_t'(s) || init.fabric_open !== 1'b0)
        fail($sformatf(
             "sweep cycle %0d: valid %b set %0d open %b",
             s,
             init.sweep_valid,
             init.sweep_set,
             init.fabric_open
             ));
      @(negedge clk);
      #1;
    end
    expect_equal("sweep over", init.sweep_valid, 0);
    expect_equal("fabric open after sweep", init.fabric_open, 1);
    expect_equal("ports shut after sweep", init.ports_open, 0);
    expect_equal("rx ready once open", rx.ready, 1);
    wait_cluster_reset(want_epoch, hold_cycles);
  endtask

  task automatic wait_cluster_reset(input epoch_t want_epoch, input int hold_cycles);
    int cycles;
    cycles = 0;
    while (tx.valid !== 1'b1 && cycles < 8) begin
      @(negedge clk);
      cycles++;
    end
    expect_equal("ClusterReset valid", tx.valid, 1);
    expect_equal("ClusterReset type", tx.hdr.msg_type, MSG_CLRESET);
    expect_equal("ClusterReset dst", tx.hdr.dst, HOME_NODE);
    expect_equal("ClusterReset src", tx.hdr.src, node_t'(cluster_id));
    expect_equal("ClusterReset epoch", tx.hdr.dst_epoch, want_epoch);
    expect_equal("ClusterReset tag cluster", tx.hdr.tag.cluster, cluster_id);
    repeat (hold_cycles) begin
      @(negedge clk);
      expect_equal("ClusterReset held", tx.valid, 1);
    end
    tx.ready = 1'b1;
    @(negedge clk);
    tx.ready = 1'b0;
    expect_equal("ClusterReset taken once", tx.valid, 0);
  endtask

  // the report is registered, so it is up in the cycle after the handshake
  task automatic expect_reset_error(input syndrome_e syndrome);
    #1;
    expect_equal("reset controller error valid", reset_err.valid, 1);
    expect_equal("reset controller syndrome", reset_err.rec.syndrome, syndrome);
  endtask

  task automatic open_after_ack(input epoch_t want_epoch);
    send_ack(MSG_CLRESETACK, want_epoch);
    expect_equal("ports open after ack", init.ports_open, 1);
  endtask

  time last_send_time;

  always @(posedge clk) begin
    if (tx.valid && tx.ready) last_send_time = $time;
  end

  // random reports from the testbench sources
  int stim_percent;
  logic stim_on;
  syndrome_e stim_fixed;

  logic pair_on;
  logic [NUM_ERR_SRC-1:1] pair_valid;
  err_rec_t [NUM_ERR_SRC-1:1] pair_rec;

  always @(negedge clk) begin
    for (int s = 1; s < NUM_ERR_SRC; s++) begin
      if (pair_on) begin
        stim_valid[s] <= pair_valid[s];
        stim_rec[s]   <= pair_rec[s];
        continue;
      end
      stim_valid[s] <= stim_on && ($urandom_range(99) < stim_percent);
      stim_rec[s].syndrome <= (stim_fixed != SYN_NONE) ? stim_fixed : syndrome_e'($urandom_range(
          1, 21
      ));
      stim_rec[s].source <= err_src_e'($urandom_range(6));
      stim_rec[s].msg_type <= 5'($urandom());
      stim_rec[s].src_node <= node_t'($urandom());
      stim_rec[s].core <= core_t'($urandom());
      stim_rec[s].addr <= line_addr_t'({$urandom(), $urandom()});
    end
  end

  // two reports in one cycle into an empty log, the lower SOURCE on the higher input
  task automatic same_cycle_pair(input int low_input, input err_src_e low_input_source,
                                 input syndrome_e low_input_syndrome, input int high_input,
                                 input err_src_e high_input_source,
                                 input syndrome_e high_input_syndrome);
    int rdata;
    err_src_e want;
    pair_valid = '0;
    pair_rec = '0;
    pair_valid[low_input] = 1'b1;
    pair_rec[low_input].syndrome = low_input_syndrome;
    pair_rec[low_input].source = low_input_source;
    pair_rec[low_input].addr = line_addr_t'(40'h11_2233_4455);
    pair_valid[high_input] = 1'b1;
    pair_rec[high_input].syndrome = high_input_syndrome;
    pair_rec[high_input].source = high_input_source;
    pair_rec[high_input].addr = line_addr_t'(40'h66_7788_99aa);
    want = (high_input_source < low_input_source) ? high_input_source : low_input_source;
    @(posedge clk);
    pair_on = 1'b1;
    @(posedge clk);
    pair_on = 1'b0;
    repeat (2) @(negedge clk);
    apb_read(hv("LOG_STATUS_OFFSET"), rdata);
    expect_equal("one record of the pair", field_get("LOG_STATUS_LEVEL", rdata), 1);
    apb_read(hv("LOG_DATA0_OFFSET"), rdata);
    expect_equal($sformatf("source kept of %0d and %0d", low_input_source, high_input_source),
                 field_get("LOG_DATA0_SOURCE", rdata), int'(want));
    apb_check(hv("LOG_DATA0_OFFSET"));
    apb_check(hv("LOG_DATA1_OFFSET"));
    apb_check(hv("LOG_STATUS_OFFSET"));
    apb_write(hv("LOG_POP_OFFSET"), field_put("LOG_POP_POP", 1));
  endtask

  task automatic drain_log();
    int level;
    int guard;
    guard = 0;
    forever begin
      int rdata;
      apb_read(hv("LOG_STATUS_OFFSET"), rdata);
      level = field_get("LOG_STATUS_LEVEL", rdata);
      expect_equal("log level", level, model_log.size());
      if (level == 0 || guard > 40) break;
      apb_check(hv("LOG_DATA0_OFFSET"));
      apb_check(hv("LOG_DATA1_OFFSET"));
      apb_check(hv("LOG_DATA2_OFFSET"));
      apb_write(hv("LOG_POP_OFFSET"), field_put("LOG_POP_POP", 1));
      guard++;
    end
  endtask

  initial begin
    int rdata;
    logic slverr;
    epoch_t epoch_before;
    int cycles;

    checks = 0;
    reports_seen = 0;
    stim_on = 1'b0;
    stim_percent = 0;
    stim_fixed = SYN_NONE;
    stim_valid = '0;
    stim_rec = '0;
    pair_on = 1'b0;
    pair_valid = '0;
    pair_rec = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    tx.ready = 1'b0;
    rx.valid = 1'b0;
    rx.hdr = '0;
    rx.data = '0;
    rx.poison = 1'b0;
    cluster_id = 3'd5;
    model_reset();

    // power on
    por_n = 1'b0;
    rst_n = 1'b0;
    apb_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    expect_equal("pready in reset", pready, 0);
    expect_equal("ports shut in reset", init.ports_open, 0);
    por_n = 1'b1;
    apb_rst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    expect_equal("epoch after power on", epoch, 0);

    // sweep, a held ClusterReset, a stale ack, a lost ack and the resend
    check_sweep_and_send(2'd0, 3);
    send_ack(MSG_CLRESETACK, 2'd2);
    expect_reset_error(SYN_STALE_EPOCH);
    expect_equal("ports shut after stale ack", init.ports_open, 0);
    cycles = 0;
    while (tx.valid !== 1'b1 && cycles < ACK_TIMEOUT + 10) begin
      @(negedge clk);
      cycles++;
    end
    expect_equal("resend after the timeout", ($time - last_send_time - 5) / 10, ACK_TIMEOUT);

    // an ack taken while the resend waits opens the ports only once the resend has gone
    send_ack(MSG_CLRESETACK, 2'd0);
    repeat (6) begin
      expect_equal("ports shut while the resend waits", init.ports_open, 0);
      expect_equal("resend still offered", tx.valid, 1);
      @(negedge clk);
    end
    wait_cluster_reset(2'd0, 0);
    expect_equal("ports open in the cycle after the resend", init.ports_open, 1);
    apb_read(hv("STATUS_OFFSET"), rdata);
    expect_equal("status fabric open", field_get("STATUS_FABRIC_OPEN", rdata), 1);
    expect_equal("status ports open", field_get("STATUS_PORTS_OPEN", rdata), 1);
    expect_equal("status epoch", field_get("STATUS_EPOCH", rdata), 0);
    expect_equal("status cluster", field_get("STATUS_CLUSTER_ID", rdata), cluster_id);

    // a duplicate ack is dropped quietly, a wrong type is reported
    send_ack(MSG_CLRESETACK, 2'd0);
    #1;
    expect_equal("duplicate ack not reported", reset_err.valid, 0);
    send_ack(MSG_WBACK, 2'd0);
    expect_reset_error(SYN_UNEXPECTED);
    expect_equal("ports stay open", init.ports_open, 1);
    apb_check(hv("LOG_STATUS_OFFSET"));
    apb_check(hv("LOG_DATA0_OFFSET"));
    apb_check(hv("CNT_BASE") + 4 * hv("CLASS_STALE"));
    apb_check(hv("CNT_BASE") + 4 * hv("CLASS_PROTOCOL"));

    // register reset alone, with the cache open
    @(negedge clk);
    apb_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    apb_rst_n = 1'b1;
    expect_equal("cache stays open over a register reset", init.ports_open, 1);
    expect_equal("epoch kept over a register reset", epoch, 0);

    // every offset of the header against the block, then the rest of the space
    for (int i = 0; i < hdr_num_regs(); i++) begin
      int offset;
      int access;
      int wmask;
      offset = hdr_reg(i, 0);
      access = hdr_reg(i, 2);
      wmask  = hdr_reg(i, 3);
      if (offset != hv("STATUS_OFFSET")) begin
        apb_read(offset, rdata);
        expect_equal($sformatf("reset value at %03h", offset), rdata,
                     (access == ACCESS_WO) ? 0 : hdr_reg(i, 1));
      end
      apb_access(1'b1, offset, '1, rdata, slverr, 1'b0);
      expect_equal($sformatf("pslverr writing %03h", offset), slverr, access == ACCESS_RO);
      apb_read(offset, rdata);
      if (access == ACCESS_RW) begin
        expect_equal($sformatf("ones read back at %03h", offset), rdata, wmask);
        apb_write(offset, 0);
        apb_read(offset, rdata);
        expect_equal($sformatf("zeros read back at %03h", offset), rdata, 0);
        apb_write(offset, hdr_reg(i, 1));
      end else if (access == ACCESS_WO) begin
        expect_equal($sformatf("write-only %03h reads zero", offset), rdata, 0);
      end else if (access == ACCESS_RO && offset != hv("STATUS_OFFSET")) begin
        expect_equal($sformatf("read-only %03h unchanged", offset), rdata, hdr_reg(i, 1));
      end
    end
    for (int offset = 0; offset < 4096; offset += 4) begin
      logic mapped;
      mapped = 1'b0;
      for (int i = 0; i < hdr_num_regs(); i++) if (hdr_reg(i, 0) == offset) mapped = 1'b1;
      if (!mapped) begin
        apb_access(1'b0, offset, 0, rdata, slverr, 1'b0);
        expect_equal($sformatf("pslverr reading unmapped %03h", offset), slverr, 1);
        apb_access(1'b1, offset, '1, rdata, slverr, 1'b0);
        expect_equal($sformatf("pslverr writing unmapped %03h", offset), slverr, 1);
      end
    end
    apb_access(1'b0, hv("ID_OFFSET") + 2, 0, rdata, slverr, 1'b0);
    expect_equal("pslverr on an unaligned address", slverr, 1);

    // settings reach the configuration interface
    apb_write(hv("BACKOFF_BASE_OFFSET"), field_put("BACKOFF_BASE_CYCLES", 8'h5a));
    apb_write(hv("ESC_THRESHOLD_OFFSET"), field_put("ESC_THRESHOLD_ATTEMPTS", 9));
    expect_equal("cfg backoff", cfg.backoff_base, 8'h5a);
    expect_equal("cfg threshold", cfg.esc_threshold, 9);
    expect_equal("cfg epoch", cfg.epoch, epoch);
    expect_equal("cfg cluster", cfg.cluster_id, cluster_id);
    fork
      apb_write(hv("ECC_INJECT_OFFSET"), field_put("ECC_INJECT_FLIP", 3) | field_put(
                "ECC_INJECT_ARM", 1));
      begin
        cycles = 0;
        for (int n = 0; n < 6; n++) begin
          @(posedge clk);
          #1;
          if (cfg.ecc_inject_valid) begin
            cycles++;
            expect_equal("inject bits", cfg.ecc_inject_bits, 3);
          end
        end
      end
    join
    expect_equal("one inject pulse", cycles, 1);
    apb_read(hv("ECC_INJECT_OFFSET"), rdata);
    expect_equal("inject arm reads zero", rdata, field_put("ECC_INJECT_FLIP", 3));

    // a fabric report against each other unit's on a lower input, and WBB against FWD
    drain_log();
    same_cycle_pair(1, ERR_SRC_CORE, SYN_REQ_OPCODE, 3, ERR_SRC_FABRIC, SYN_BAD_TYPE);
    same_cycle_pair(1, ERR_SRC_TRACKER, SYN_GRANTACK_NONE, 2, ERR_SRC_FABRIC, SYN_BAD_TYPE);
    same_cycle_pair(2, ERR_SRC_RAC, SYN_NO_ENTRY, 3, ERR_SRC_FABRIC, SYN_BAD_TYPE);
    same_cycle_pair(1, ERR_SRC_FWD, SYN_SEQ_WINDOW, 3, ERR_SRC_FABRIC, SYN_BAD_TYPE);
    same_cycle_pair(2, ERR_SRC_WBB, SYN_NO_ENTRY, 3, ERR_SRC_FABRIC, SYN_BAD_TYPE);
    same_cycle_pair(1, ERR_SRC_WBB, SYN_NO_ENTRY, 2, ERR_SRC_FWD, SYN_SEQ_WINDOW);
    same_cycle_pair(1, ERR_SRC_FABRIC, SYN_CRC, 2, ERR_SRC_FABRIC, SYN_BAD_TYPE);
    apb_write(hv("CNT_CLEAR_OFFSET"), field_put("CNT_CLEAR_CLASS", 8'hff) | field_put(
              "CNT_CLEAR_OVERFLOW", 1));
    apb_write(hv("IRQ_STATUS_OFFSET"), field_put("IRQ_STATUS_CLASS", 8'hff));

    // random traffic against the model
    apb_write(hv("IRQ_ENABLE_OFFSET"), field_put("IRQ_ENABLE_CLASS", 8'ha5));
    stim_on = 1'b1;
    for (int n = 0; n < 3000; n++) begin
      int offset;
      stim_percent = (n % 1000 < 500) ? 8 : 40;
      case ($urandom_range(
          9
      ))
        0: apb_write(hv("LOG_POP_OFFSET"), field_put("LOG_POP_POP", 1));
        1: apb_write(hv("IRQ_STATUS_OFFSET"), field_put("IRQ_STATUS_CLASS", $urandom()));
        2: apb_write(hv("IRQ_ENABLE_OFFSET"), field_put("IRQ_ENABLE_CLASS", $urandom()));
        3:
        if ($urandom_range(9) == 0)
          apb_write(hv("CNT_CLEAR_OFFSET"), field_put("CNT_CLEAR_CLASS", $urandom()) | field_put(
                    "CNT_CLEAR_OVERFLOW", $urandom()));
        4:
        if ($urandom_range(19) == 0)
          apb_write(hv("CTRL_OFFSET"), field_put("CTRL_LOG_EN", (n % 5) != 0));
        5: apb_check(hv("LOG_STATUS_OFFSET"));
        6: apb_check(hv("LOG_DATA0_OFFSET") + 4 * $urandom_range(2));
        7: apb_check(hv("IRQ_STATUS_OFFSET"));
        default: apb_check(hv("CNT_BASE") + 4 * $urandom_range(NUM_ERR_CLASSES - 1));
      endcase
    end
    apb_write(hv("CTRL_OFFSET"), field_put("CTRL_LOG_EN", 1));
    stim_on = 1'b0;
    repeat (2) @(negedge clk);
    for (int c = 0; c < NUM_ERR_CLASSES; c++) apb_check(hv("CNT_BASE") + 4 * c);
    drain_log();

    // log order, then a full log and its overflow count
    apb_write(hv("CNT_CLEAR_OFFSET"), field_put("CNT_CLEAR_OVERFLOW", 1));
    stim_on = 1'b1;
    stim_percent = 100;
    repeat (20) @(negedge clk);
    stim_on = 1'b0;
    @(negedge clk);
    apb_check(hv("LOG_STATUS_OFFSET"));
    expect_equal("log full", model_log.size(), hv("LOG_DEPTH"));
    expect_equal("overflow counted", model_overflow, 3 * 20 - hv("LOG_DEPTH"));
    drain_log();
    apb_write(hv("CNT_CLEAR_OFFSET"), field_put("CNT_CLEAR_CLASS", 8'hff) | field_put(
              "CNT_CLEAR_OVERFLOW", 1));
    apb_check(hv("LOG_STATUS_OFFSET"));

    // saturation of a class counter and of the overflow count
    stim_fixed = SYN_CRC;
    stim_on = 1'b1;
    repeat (CNT_MAX / 3 + 50) @(negedge clk);
    stim_on = 1'b0;
    stim_fixed = SYN_NONE;
    @(negedge clk);
    apb_check(hv("CNT_BASE") + 4 * hv("CLASS_INTEGRITY"));
    apb_check(hv("LOG_STATUS_OFFSET"));
    expect_equal("counter saturated", model_count[hv("CLASS_INTEGRITY")], CNT_MAX);
    expect_equal("overflow saturated", model_overflow, CNT_MAX);

    // masking: status is kept while the class is disabled
    apb_write(hv("IRQ_ENABLE_OFFSET"), 0);
    apb_write(hv("IRQ_STATUS_OFFSET"), field_put("IRQ_STATUS_CLASS", 8'hff));
    apb_check(hv("IRQ_STATUS_OFFSET"));
    expect_equal("irq quiet with nothing pending", irq, 0);
    stim_fixed = SYN_ECC_CORRECTED;
    stim_on = 1'b1;
    @(negedge clk);
    stim_on = 1'b0;
    stim_fixed = SYN_NONE;
    repeat (2) @(negedge clk);
    apb_check(hv("IRQ_STATUS_OFFSET"));
    expect_equal("irq masked", irq, 0);
    apb_write(hv("IRQ_ENABLE_OFFSET"), field_put("IRQ_ENABLE_CLASS", 1 << hv("CLASS_ECC_CORR")));
    expect_equal("irq raised by enable", irq, 1);
    apb_write(hv("IRQ_STATUS_OFFSET"), field_put("IRQ_STATUS_CLASS", 1 << hv("CLASS_ECC_CORR")));
    expect_equal("irq cleared", irq, 0);

    // register reset in mid-traffic, with a transfer held over it
    apb_write(hv("BACKOFF_BASE_OFFSET"), 8'h33);
    stim_on = 1'b1;
    stim_percent = 30;
    repeat (20) @(negedge clk);
    apb_rst_n = 1'b0;
    psel = 1'b1;
    paddr = APB_ADDR_W'(hv("BACKOFF_BASE_OFFSET"));
    pwrite = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    repeat (3) begin
      #4;
      expect_equal("no ready during register reset", pready, 0);
      expect_equal("cache open during register reset", init.ports_open, 1);
      @(negedge clk);
    end
    apb_rst_n = 1'b1;
    #4;
    expect_equal("held transfer ready in the first cycle", pready, 1);
    expect_equal("held transfer reads the reset value", prdata, hv("BACKOFF_BASE_RESET"));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    apb_check(hv("LOG_STATUS_OFFSET"));

    // and a setup phase in the first cycle after the reset ends
    apb_rst_n = 1'b0;
    @(negedge clk);
    apb_rst_n = 1'b1;
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = APB_ADDR_W'(hv("ESC_THRESHOLD_OFFSET"));
    pwdata = 7;
    @(negedge clk);
    penable = 1'b1;
    #4;
    expect_equal("first access ready", pready, 1);
    expect_equal("first access no error", pslverr, 0);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    expect_equal("first access wrote", cfg.esc_threshold, 7);
    stim_on = 1'b0;
    drain_log();

    // cache reset alone: the epoch moves, the registers and log stay
    apb_write(hv("BACKOFF_BASE_OFFSET"), 8'h44);
    stim_on = 1'b1;
    stim_percent = 20;
    repeat (5) @(negedge clk);
    epoch_before = epoch;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    expect_equal("epoch advanced once", epoch, epoch_t'(epoch_before + 2'd1));
    expect_equal("ports shut in cache reset", init.ports_open, 0);
    expect_equal("fabric shut in cache reset", init.fabric_open, 0);
    expect_equal("no sweep during reset", init.sweep_valid, 0);
    rst_n = 1'b1;
    fork
      check_sweep_and_send(epoch_t'(epoch_before + 2'd1), 0);
      begin
        apb_read(hv("BACKOFF_BASE_OFFSET"), rdata);
        expect_equal("settings kept over a cache reset", rdata, 8'h44);
        apb_check(hv("LOG_STATUS_OFFSET"));
      end
    join
    open_after_ack(epoch_t'(epoch_before + 2'd1));
    stim_on = 1'b0;
    apb_read(hv("STATUS_OFFSET"), rdata);
    expect_equal("status shows the new epoch", field_get("STATUS_EPOCH", rdata), epoch);

    // the epoch wraps, and power-on reset alone clears it
    repeat (3) begin
      epoch_before = epoch;
      @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      expect_equal("epoch steps", epoch, epoch_t'(epoch_before + 2'd1));
    end
    por_n = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    por_n = 1'b1;
    repeat (2) @(negedge clk);
    expect_equal("epoch cleared by power-on reset", epoch, 0);
    rst_n = 1'b1;
    check_sweep_and_send(2'd0, 1);
    open_after_ack(2'd0);
    drain_log();

    if (reports_seen <= 1000) fail($sformatf("only %0d reports", reports_seen));
    finish("regs", $sformatf("%0d checks, %0d reports", checks, reports_seen));
  end

endmodule
