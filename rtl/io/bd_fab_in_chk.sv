module bd_fab_in_chk
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fab_fwd_in_valid,
    input logic fab_fwd_in_ready,
    input logic fab_rsp_in_valid,
    input logic fab_rsp_in_ready,
    input logic fab_dat_in_valid,
    input logic fab_dat_in_ready,
    input logic fwd_out_valid,
    input logic fwd_ok,
    input msg_type_e fwd_type,
    input logic fwd_out_ready,
    input logic rsp_valid_q,
    input logic rsp_ok,
    input msg_type_e rsp_type,
    input logic dat_valid_q,
    input logic dat_ok,
    input msg_type_e dat_type
);

  // ports closed in reset
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !fab_fwd_in_ready && !fab_rsp_in_ready &&
      !fab_dat_in_ready);
  a_rsp_dat_open_together :
  assert property (@(posedge clk) disable iff (!rst_n) fab_rsp_in_ready == fab_dat_in_ready);

  // one cycle from the port to the unit
  a_fwd_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fab_fwd_in_valid && fab_fwd_in_ready) |=> fwd_out_valid);
  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fab_rsp_in_valid && fab_rsp_in_ready) |=> rsp_valid_q);
  a_dat_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fab_dat_in_valid && fab_dat_in_ready) |=> dat_valid_q);

  // a failed message is dropped at once
  a_fwd_bad_drains :
  assert property (@(posedge clk) disable iff (!rst_n) (fwd_out_valid && !fwd_ok) |-> fwd_out_ready);

  // what passes is carried on its own port
  a_fwd_types :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fwd_out_valid && fwd_ok) |-> (fwd_type inside {MSG_FWDGETS, MSG_FWDGETX, MSG_INV}));
  a_rsp_types :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rsp_valid_q && rsp_ok) |->
      (rsp_type inside {MSG_GRANTX, MSG_NACK, MSG_WBACK, MSG_CLRESETACK}));
  a_dat_types :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dat_valid_q && dat_ok) |-> dat_type == MSG_DATA);

endmodule

bind bd_fab_in bd_fab_in_chk u_fab_in_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fab_fwd_in_valid(fab_fwd_in_valid),
    .fab_fwd_in_ready(fab_fwd_in_ready),
    .fab_rsp_in_valid(fab_rsp_in_valid),
    .fab_rsp_in_ready(fab_rsp_in_ready),
    .fab_dat_in_valid(fab_dat_in_valid),
    .fab_dat_in_ready(fab_dat_in_ready),
    .fwd_out_valid(fwd_out_valid),
    .fwd_ok(fwd_ok),
    .fwd_type(fwd_entry.hdr.msg_type),
    .fwd_out_ready(fwd_out_ready),
    .rsp_valid_q(rsp_valid_q),
    .rsp_ok(rsp_ok),
    .rsp_type(rsp_hdr_q.msg_type),
    .dat_valid_q(dat_valid_q),
    .dat_ok(dat_ok),
    .dat_type(dat_hdr_q.msg_type)
);
