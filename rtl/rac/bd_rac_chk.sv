module bd_rac_chk
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ev_valid[NUM_BANKS],
    input bank_evt_t ev[NUM_BANKS],
    input logic [NUM_BANKS-1:0] fill_valid,
    input logic fill_ready[NUM_BANKS],
    input pass_t fill_pass[NUM_BANKS],
    input logic req_valid,
    input logic req_ready,
    input fab_hdr_t req_hdr,
    input logic ub_valid,
    input logic ub_ready,
    input fab_hdr_t ub_hdr,
    input logic rsp_in_ready,
    input logic dat_in_ready,
    input logic rsv_valid,
    input logic rsv_grant,
    input logic wr_valid,
    input logic [NUM_RAC-1:0] rac_filling,
    input logic err_dat_valid,
    input err_rec_t err_dat_rec,
    input logic err_rsp_valid,
    input err_rec_t err_rsp_rec
);

  // fill passes seen installed, per entry, so an Unblock can be matched to one
  logic [NUM_RAC-1:0] filled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) filled_q <= '0;
    else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_valid[b] && ev[b].kind == EVT_FILL_DONE) filled_q[ev[b].rac] <= 1'b1;
      end
      if (ub_valid && ub_ready) filled_q[ub_hdr.tag.entry] <= 1'b0;
    end
  end

  // victims seen out on the event buses, kept apart from the unit's own flags
  logic [NUM_RAC-1:0] out_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) out_seen_q <= '0;
    else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_valid[b] && ev[b].kind == EVT_EVICT_DONE) out_seen_q[ev[b].rac] <= 1'b1;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ev_valid[b] && ev[b].kind == EVT_MISS) out_seen_q[ev[b].trk] <= !ev[b].victim_valid;
      end
    end
  end

  // offers hold until taken
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req_hdr
  ));

  a_ub_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ub_valid && !ub_ready |=> ub_valid && $stable(
      ub_hdr
  ));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_fill
    a_fill_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid[b] && !fill_ready[b] |=> fill_valid[b] && $stable(
        fill_pass[b]
    ));

    a_fill_bank :
    assert property (@(posedge clk) disable iff (!rst_n) fill_valid[b] |-> addr_bank(
        fill_pass[b].addr
    ) == BANK_W'(b));

    // a fill writes the way its victim held, so it waits until the victim is out
    a_fill_after_victim :
    assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid[b] |-> out_seen_q[fill_pass[b].rac]);
  end

  // messages to the home
  a_req_home :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> req_hdr.dst == HOME_NODE && msg_vnet(
      req_hdr.msg_type
  ) == VNET_REQ);

  a_unblock_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    ub_valid |-> ub_hdr.msg_type == MSG_UNBLOCK && filled_q[ub_hdr.tag.entry]);

  // inbound answers are always sunk
  a_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_in_ready && dat_in_ready);

  a_rsv_one_shot :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_grant |-> rsv_valid);

  a_wr_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(wr_valid));

  a_filling_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rac_filling));

  a_err_dat_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_dat_valid |-> err_dat_rec.source == ERR_SRC_RAC && err_dat_rec.syndrome != SYN_NONE);

  a_err_rsp_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_rsp_valid |-> err_rsp_rec.source == ERR_SRC_RAC && err_rsp_rec.syndrome != SYN_NONE);

endmodule

bind bd_rac bd_rac_chk u_bd_rac_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ev_valid(ev_valid),
    .ev(ev),
    .fill_valid(fill_valid),
    .fill_ready(fill_ready),
    .fill_pass(fill_pass),
    .req_valid(req_out.valid),
    .req_ready(req_out.ready),
    .req_hdr(req_out.hdr),
    .ub_valid(rsp_out.valid),
    .ub_ready(rsp_out.ready),
    .ub_hdr(rsp_out.hdr),
    .rsp_in_ready(rsp_in.ready),
    .dat_in_ready(dat_in.ready),
    .rsv_valid(rsp.rsv_valid),
    .rsv_grant(rsp.rsv_grant),
    .wr_valid(rsp.wr_valid),
    .rac_filling(wake.rac_filling),
    .err_dat_valid(err_dat.valid),
    .err_dat_rec(err_dat.rec),
    .err_rsp_valid(err_rsp.valid),
    .err_rsp_rec(err_rsp.rec)
);
