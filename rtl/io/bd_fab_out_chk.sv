module bd_fab_out_chk
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input node_t own_node,
    input logic fab_req_out_valid,
    input logic fab_req_out_ready,
    input fab_msg_t fab_req_out_msg,
    input logic fab_rsp_out_valid,
    input logic fab_rsp_out_ready,
    input fab_msg_t fab_rsp_out_msg,
    input logic fab_dat_out_valid,
    input logic fab_dat_out_ready,
    input fab_dat_t fab_dat_out_msg,
    input logic [2:0] rsp_cand,
    input logic [2:0] rsp_gnt,
    input logic [1:0] dat_cand,
    input logic [1:0] dat_gnt,
    input logic ctl_ready,
    input logic ctl_inside,
    input logic req_hold,
    input logic dat_hold,
    input logic unblock_second,
    input line_addr_t unblock_second_addr
);

  function automatic logic unblock_of(input fab_msg_t rsp_msg, input line_addr_t addr);
    unblock_of = rsp_msg.hdr.msg_type == MSG_UNBLOCK && rsp_msg.hdr.addr == addr;
  endfunction


  // port handshakes
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fab_req_out_valid && !fab_req_out_ready) |=> fab_req_out_valid && $stable(
      fab_req_out_msg
  ));
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fab_rsp_out_valid && !fab_rsp_out_ready) |=> fab_rsp_out_valid && $stable(
      fab_rsp_out_msg
  ));
  a_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fab_dat_out_valid && !fab_dat_out_ready) |=> fab_dat_out_valid && $stable(
      fab_dat_out_msg
  ));

  // source stamp and check word
  a_req_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_req_out_valid |-> (fab_req_out_msg.hdr.src == own_node) &&
      (fab_req_out_msg.crc == crc_hdr(
      fab_req_out_msg.hdr
  )));
  a_rsp_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_rsp_out_valid |-> (fab_rsp_out_msg.hdr.src == own_node) &&
      (fab_rsp_out_msg.crc == crc_hdr(
      fab_rsp_out_msg.hdr
  )));
  a_dat_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_dat_out_valid |-> (fab_dat_out_msg.hdr.src == own_node) && (fab_dat_out_msg.crc ==
      crc_dat(
      fab_dat_out_msg.hdr, fab_dat_out_msg.data, fab_dat_out_msg.poison
  )));

  // each message on its own vnet
  a_req_vnet :
  assert property (@(posedge clk) disable iff (!rst_n) fab_req_out_valid |-> msg_vnet(
      fab_req_out_msg.hdr.msg_type
  ) == VNET_REQ);
  a_rsp_vnet :
  assert property (@(posedge clk) disable iff (!rst_n) fab_rsp_out_valid |-> msg_vnet(
      fab_rsp_out_msg.hdr.msg_type
  ) == VNET_RSP);
  a_dat_vnet :
  assert property (@(posedge clk) disable iff (!rst_n) fab_dat_out_valid |-> msg_vnet(
      fab_dat_out_msg.hdr.msg_type
  ) == VNET_DAT);

  // arbitration
  a_rsp_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      rsp_gnt
  ) && ((rsp_gnt & ~rsp_cand) == '0));
  a_dat_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      dat_gnt
  ) && ((dat_gnt & ~dat_cand) == '0));

  // the ClusterReset is taken once, at its transfer on the port
  a_ctl_taken_at_port :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_ready |->
      fab_rsp_out_valid && fab_rsp_out_ready && fab_rsp_out_msg.hdr.msg_type == MSG_CLRESET);
  a_ctl_queued_once :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_inside |-> !rsp_gnt[2]);

  // nothing about a line leaves ahead of its Unblock
  a_req_after_unblock :
  assert property (@(posedge clk) disable iff (!rst_n) fab_req_out_valid |-> !req_hold &&
      !(fab_rsp_out_valid && unblock_of(
      fab_rsp_out_msg, fab_req_out_msg.hdr.addr
  )) && !(unblock_second && unblock_second_addr == fab_req_out_msg.hdr.addr));
  a_dat_after_unblock :
  assert property (@(posedge clk) disable iff (!rst_n) fab_dat_out_valid |-> !dat_hold &&
      !(fab_rsp_out_valid && unblock_of(
      fab_rsp_out_msg, fab_dat_out_msg.hdr.addr
  )) && !(unblock_second && unblock_second_addr == fab_dat_out_msg.hdr.addr));

endmodule

bind bd_fab_out bd_fab_out_chk u_fab_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .own_node(own_node),
    .fab_req_out_valid(fab_req_out_valid),
    .fab_req_out_ready(fab_req_out_ready),
    .fab_req_out_msg(fab_req_out_msg),
    .fab_rsp_out_valid(fab_rsp_out_valid),
    .fab_rsp_out_ready(fab_rsp_out_ready),
    .fab_rsp_out_msg(fab_rsp_out_msg),
    .fab_dat_out_valid(fab_dat_out_valid),
    .fab_dat_out_ready(fab_dat_out_ready),
    .fab_dat_out_msg(fab_dat_out_msg),
    .rsp_cand(rsp_cand),
    .rsp_gnt(rsp_gnt),
    .dat_cand(dat_cand),
    .dat_gnt(dat_gnt),
    .ctl_ready(ctl_rsp.ready),
    .ctl_inside(ctl_inside_q),
    .req_hold(hold.req_hold),
    .dat_hold(hold.dat_hold),
    .unblock_second(unblock_second),
    .unblock_second_addr(rsp_last_addr_q)
);
