module tb;
  import bd_pkg::*;
  import bd_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  logic apb_rst_n;
  logic por_n;
  logic model_por_n;
  logic [CLUSTER_W-1:0] cluster_id;

  logic [NUM_CORES-1:0] core_req_valid;
  logic [NUM_CORES-1:0] core_req_ready;
  logic [NUM_CORES-1:0][1:0] core_req_op;
  logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_req_id;
  logic [NUM_CORES-1:0][PA_W-1:0] core_req_addr;

  logic [NUM_CORES-1:0] core_rsp_valid;
  logic [NUM_CORES-1:0] core_rsp_ready;
  logic [NUM_CORES-1:0][2:0] core_rsp_op;
  logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_rsp_id;
  logic [NUM_CORES-1:0][PA_W-1:0] core_rsp_addr;
  logic [NUM_CORES-1:0] core_rsp_beat;
  logic [NUM_CORES-1:0][BEAT_W-1:0] core_rsp_data;
  logic [NUM_CORES-1:0] core_rsp_poison;

  logic [NUM_CORES-1:0] core_snp_valid;
  logic [NUM_CORES-1:0] core_snp_ready;
  logic [NUM_CORES-1:0] core_snp_op;
  logic [NUM_CORES-1:0][PA_W-1:0] core_snp_addr;
  logic [NUM_CORES-1:0][SNP_TAG_W-1:0] core_snp_tag;

  logic [NUM_CORES-1:0] core_srsp_valid;
  logic [NUM_CORES-1:0] core_srsp_ready;
  logic [NUM_CORES-1:0][1:0] core_srsp_op;
  logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_srsp_id;
  logic [NUM_CORES-1:0][SNP_TAG_W-1:0] core_srsp_tag;
  logic [NUM_CORES-1:0][PA_W-1:0] core_srsp_addr;
  logic [NUM_CORES-1:0] core_srsp_beat;
  logic [NUM_CORES-1:0][BEAT_W-1:0] core_srsp_data;
  logic [NUM_CORES-1:0] core_srsp_poison;

  logic fab_req_out_valid;
  logic fab_req_out_ready;
  logic [FAB_MSG_W-1:0] fab_req_out_msg;
  logic fab_rsp_out_valid;
  logic fab_rsp_out_ready;
  logic [FAB_MSG_W-1:0] fab_rsp_out_msg;
  logic fab_dat_out_valid;
  logic fab_dat_out_ready;
  logic [FAB_DAT_W-1:0] fab_dat_out_msg;
  logic fab_fwd_in_valid;
  logic fab_fwd_in_ready;
  logic [FAB_MSG_W-1:0] fab_fwd_in_msg;
  logic fab_rsp_in_valid;
  logic fab_rsp_in_ready;
  logic [FAB_MSG_W-1:0] fab_rsp_in_msg;
  logic fab_dat_in_valid;
  logic fab_dat_in_ready;
  logic [FAB_DAT_W-1:0] fab_dat_in_msg;

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  assign cluster_id = CLUSTER_W'(DUT_NODE);

  always #1 clk = ~clk;

  bd_l2 u_dut (.*);

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_l1
    bd_l1_model u_l1 (
        .clk        (clk),
        .rst_n      (rst_n),
        .core       (c),
        .req_valid  (core_req_valid[c]),
        .req_ready  (core_req_ready[c]),
        .req_op     (core_req_op[c]),
        .req_id     (core_req_id[c]),
        .req_addr   (core_req_addr[c]),
        .rsp_valid  (core_rsp_valid[c]),
        .rsp_ready  (core_rsp_ready[c]),
        .rsp_op     (core_rsp_op[c]),
        .rsp_id     (core_rsp_id[c]),
        .rsp_addr   (core_rsp_addr[c]),
        .rsp_beat   (core_rsp_beat[c]),
        .rsp_data   (core_rsp_data[c]),
        .rsp_poison (core_rsp_poison[c]),
        .snp_valid  (core_snp_valid[c]),
        .snp_ready  (core_snp_ready[c]),
        .snp_op     (core_snp_op[c]),
        .snp_addr   (core_snp_addr[c]),
        .snp_tag    (core_snp_tag[c]),
        .srsp_valid (core_srsp_valid[c]),
        .srsp_ready (core_srsp_ready[c]),
        .srsp_op    (core_srsp_op[c]),
        .srsp_id    (core_srsp_id[c]),
        .srsp_tag   (core_srsp_tag[c]),
        .srsp_addr  (core_srsp_addr[c]),
        .srsp_beat  (core_srsp_beat[c]),
        .srsp_data  (core_srsp_data[c]),
        .srsp_poison(core_srsp_poison[c])
    );
  end

  bd_fabric_model u_fabric (
      .*,
      .por_n(model_por_n)
  );

  bd_home_model u_home (
      .clk  (clk),
      .por_n(model_por_n)
  );

  for (genvar r = 1; r <= NUM_REMOTE; r++) begin : g_remote
    bd_remote_cluster #(
        .NODE(r)
    ) u_cluster (
        .clk  (clk),
        .por_n(model_por_n)
    );
  end

  bd_tb_tests u_tests (.*);

  bd_tlm_mon u_tlm (.*);

  // the REQ ports open once the cluster has its ClusterResetAck
  always @(posedge clk) begin
    if (!rst_n) req_open <= 1'b0;
    else if (|core_req_ready) req_open <= 1'b1;
  end

  // checks at the falling edge, when every model has updated
  always @(negedge clk) begin
    check_swmr();
    if (rst_n && |core_req_ready && !cluster_acked)
      fail("dut", $sformatf("core REQ ready %b before the ClusterResetAck", core_req_ready));
    cycle++;
    if (cycle > cycle_budget) begin
      fail("tb", $sformatf("test ran past its budget of %0d cycles", cycle_budget));
      $finish;
    end
  end

  // handshake rules on the DUT's outputs
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_hold
    assert property (@(posedge clk) disable iff (!rst_n)
        core_rsp_valid[c] && !core_rsp_ready[c] |=> core_rsp_valid[c] &&
        $stable(
        core_rsp_op[c]
    ) && $stable(
        core_rsp_id[c]
    ) && $stable(
        core_rsp_addr[c]
    ) && $stable(
        core_rsp_beat[c]
    ) && $stable(
        core_rsp_data[c]
    ))
    else fail("dut", $sformatf("core %0d RSP changed or dropped before its transfer", c));
    assert property (@(posedge clk) disable iff (!rst_n)
        core_snp_valid[c] && !core_snp_ready[c] |=> core_snp_valid[c] &&
        $stable(
        core_snp_op[c]
    ) && $stable(
        core_snp_addr[c]
    ) && $stable(
        core_snp_tag[c]
    ))
    else fail("dut", $sformatf("core %0d SNP changed or dropped before its transfer", c));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      fab_req_out_valid && !fab_req_out_ready |=> fab_req_out_valid && $stable(
      fab_req_out_msg
  ))
  else fail("dut", "fabric REQ out changed or dropped before its transfer");
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_rsp_out_valid && !fab_rsp_out_ready |=> fab_rsp_out_valid && $stable(
      fab_rsp_out_msg
  ))
  else fail("dut", "fabric RSP out changed or dropped before its transfer");
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_dat_out_valid && !fab_dat_out_ready |=> fab_dat_out_valid && $stable(
      fab_dat_out_msg
  ))
  else fail("dut", "fabric DAT out changed or dropped before its transfer");

  // no transfer is accepted while the cache is in reset; outputs are unknown until the
  // first power-on reset edge
  assert property (@(posedge clk) disable iff (!por_n) !rst_n |-> core_req_ready == '0 &&
      core_srsp_ready == '0 && !fab_fwd_in_ready && !fab_rsp_in_ready && !fab_dat_in_ready)
  else
    fail("dut", $sformatf(
         "ready while rst_n is asserted: req %b srsp %b fwd %b rsp %b dat %b",
         $sampled(
             core_req_ready
         ),
         $sampled(
             core_srsp_ready
         ),
         $sampled(
             fab_fwd_in_ready
         ),
         $sampled(
             fab_rsp_in_ready
         ),
         $sampled(
             fab_dat_in_ready
         )
         ));
  assert property (@(posedge clk) !apb_rst_n && $past(!apb_rst_n) |-> !apb_pready)
  else fail("dut", "PREADY while apb_rst_n is asserted");

endmodule
