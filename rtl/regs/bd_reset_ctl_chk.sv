module bd_reset_ctl_chk
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic por_n,
    input logic rst_n_q,
    input epoch_t epoch,
    input logic sweep_valid,
    input logic fabric_open,
    input logic ports_open,
    input logic tx_valid,
    input logic tx_ready,
    input fab_hdr_t tx_hdr,
    input logic ack_current,
    input logic err_valid
);

  a_open_order :
  assert property (@(posedge clk) disable iff (!rst_n) ports_open |-> fabric_open);

  a_no_sweep_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_valid |-> !fabric_open);

  a_fabric_stays_open :
  assert property (@(posedge clk) disable iff (!rst_n) fabric_open |=> fabric_open);

  a_ports_stay_open :
  assert property (@(posedge clk) disable iff (!rst_n) ports_open |=> ports_open);

  a_ports_open_on_ack :
  assert property (@(posedge clk) disable iff (!rst_n) !ports_open ##1 ports_open |-> $past(
      ack_current
  ) || $past(
      tx_valid && tx_ready
  ));

  a_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready |=>
      tx_valid && $stable(
      tx_hdr
  ));

  a_tx_only_open :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |->
      fabric_open && !ports_open && tx_hdr.msg_type == MSG_CLRESET && tx_hdr.dst_epoch == epoch);

  a_epoch_held :
  assert property (@(posedge clk) por_n && rst_n |=> $stable(epoch));

  a_epoch_advance :
  assert property (@(posedge clk) por_n && !rst_n && rst_n_q |=> epoch == $past(epoch) + 2'd1);

  a_err_pulse_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(err_valid));

endmodule
