module tb;
  import bd_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int WATCH_CYCLES = 1200;

  logic clk = 1'b0;
  logic rst_n;
  logic apb_rst_n;
  logic por_n;

  logic [NUM_CORES-1:0] core_req_ready;
  logic [NUM_CORES-1:0] core_rsp_valid;
  logic [NUM_CORES-1:0] core_snp_valid;
  logic [NUM_CORES-1:0] core_srsp_ready;
  logic fab_req_out_valid;
  logic fab_rsp_out_valid;
  logic fab_dat_out_valid;
  logic fab_fwd_in_ready;
  logic fab_rsp_in_ready;
  logic fab_dat_in_ready;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  always #1 clk = ~clk;

  // idle neighbours: no request, every receiver ready, data outputs open
  bd_l2 u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_rst_n(apb_rst_n),
      .por_n(por_n),
      .cluster_id(CLUSTER_W'(1)),
      .core_req_valid('0),
      .core_req_ready(core_req_ready),
      .core_req_op('0),
      .core_req_id('0),
      .core_req_addr('0),
      .core_rsp_valid(core_rsp_valid),
      .core_rsp_ready('1),
      .core_rsp_op(),
      .core_rsp_id(),
      .core_rsp_addr(),
      .core_rsp_beat(),
      .core_rsp_data(),
      .core_rsp_poison(),
      .core_snp_valid(core_snp_valid),
      .core_snp_ready('1),
      .core_snp_op(),
      .core_snp_addr(),
      .core_snp_tag(),
      .core_srsp_valid('0),
      .core_srsp_ready(core_srsp_ready),
      .core_srsp_op('0),
      .core_srsp_id('0),
      .core_srsp_tag('0),
      .core_srsp_addr('0),
      .core_srsp_beat('0),
      .core_srsp_data('0),
      .core_srsp_poison('0),
      .fab_req_out_valid(fab_req_out_valid),
      .fab_req_out_ready(1'b1),
      .fab_req_out_msg(),
      .fab_rsp_out_valid(fab_rsp_out_valid),
      .fab_rsp_out_ready(1'b1),
      .fab_rsp_out_msg(),
      .fab_dat_out_valid(fab_dat_out_valid),
      .fab_dat_out_ready(1'b1),
      .fab_dat_out_msg(),
      .fab_fwd_in_valid(1'b0),
      .fab_fwd_in_ready(fab_fwd_in_ready),
      .fab_fwd_in_msg('0),
      .fab_rsp_in_valid(1'b0),
      .fab_rsp_in_ready(fab_rsp_in_ready),
      .fab_rsp_in_msg('0),
      .fab_dat_in_valid(1'b0),
      .fab_dat_in_ready(fab_dat_in_ready),
      .fab_dat_in_msg('0),
      .apb_psel(1'b0),
      .apb_penable(1'b0),
      .apb_pwrite(1'b0),
      .apb_paddr('0),
      .apb_pwdata('0),
      .apb_prdata(),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  // the cache side and the register side, each known after its own reset
  logic [4*NUM_CORES+5:0] cache_controls;
  logic [2:0] apb_controls;
  assign cache_controls = {
    core_req_ready,
    core_rsp_valid,
    core_snp_valid,
    core_srsp_ready,
    fab_req_out_valid,
    fab_rsp_out_valid,
    fab_dat_out_valid,
    fab_fwd_in_ready,
    fab_rsp_in_ready,
    fab_dat_in_ready
  };
  assign apb_controls = {apb_pready, apb_pslverr, irq};

  string scenario;
  bit watch_cache;
  bit watch_apb;
  int errors;
  int checks;

  task automatic check_known(input string when);
    checks++;
    if (watch_cache && $isunknown(cache_controls)) begin
      errors++;
      if (errors <= 10) $display("FAIL: %s: cache controls %b", when, cache_controls);
    end
    if (watch_apb && $isunknown(apb_controls)) begin
      errors++;
      if (errors <= 10)
        $display("FAIL: %s: pready %b, pslverr %b, irq %b", when, apb_pready, apb_pslverr, irq);
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    if (!$value$plusargs("reset=%s", scenario)) scenario = "power";

    // only the resets of the scenario are asserted, the others stay high
    por_n = 1'b1;
    rst_n = 1'b1;
    apb_rst_n = 1'b1;
    case (scenario)
      "power": begin
        por_n = 1'b0;
        rst_n = 1'b0;
        apb_rst_n = 1'b0;
        watch_cache = 1;
        watch_apb = 1;
      end
      "cache": begin
        rst_n = 1'b0;
        watch_cache = 1;
      end
      "apb": begin
        apb_rst_n = 1'b0;
        watch_apb = 1;
      end
      default: $fatal(1, "unknown reset scenario %s", scenario);
    endcase

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_known("last cycle of reset");
    por_n = 1'b1;
    rst_n = 1'b1;
    apb_rst_n = 1'b1;
    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
    end

    if (errors == 0) begin
      $display("PASS: %s reset, controls known in %0d cycles", scenario, checks);
      $finish;
    end else begin
      $display("FAIL: %s reset, %0d of %0d cycles with unknown controls", scenario, errors, checks);
      $fatal(1, "gate reset test failed");
    end
  end

endmodule
