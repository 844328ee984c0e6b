module bd_bank_chk
  import bd_pkg::*;
#(
    parameter int NUM_SRC = 7
) (
    input logic clk,
    input logic rst_n,
    input logic sweep_valid,
    input logic [NUM_SRC-1:0] src_valid,
    input logic [NUM_SRC-1:0] src_take,
    input logic issue,
    input logic wb_take,
    input logic wb_held,
    input logic wb_ask,
    input core_t rsv_core,
    input core_t wb_core,
    input core_vec_t rsp_full,
    input logic slot_need_issue,
    input logic slot_need_full,
    input logic rsv_valid,
    input logic p2_no_slot,
    input logic p3_rsp_write,
    input logic tag_wr_q,
    input logic p1_valid_q,
    input logic p1_hold,
    input logic [NUM_WAYS-1:0] p1_match,
    input logic p2_valid_q,
    input logic p3_valid_q,
    input logic p4_valid_q,
    input set_t p2_set,
    input set_t p3_set_q,
    input set_t p4_set_q,
    input pass_kind_e p2_kind,
    input logic p2_dir_wr,
    input logic dec_evt_valid,
    input logic dec_wbb_write,
    input logic wbb_gnt,
    input logic evt_valid,
    input evt_kind_e evt_kind,
    input logic rsp_wr_valid,
    input logic rsp_cancel_valid,
    input logic wbb_wr_valid,
    input logic fwd_data_valid,
    input logic err_valid,
    input logic poison_new,
    input logic poison_full
);

  // handshakes
  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(src_take));

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (src_take & ~src_valid) == '0);

  a_take_issue :
  assert property (@(posedge clk) disable iff (!rst_n) (src_take != '0) == issue);

  // response slots
  a_wb_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wb_take |-> wb_held);

  // a write-back of a full core cannot be granted, so it does not ask
  a_wb_ask_room :
  assert property (@(posedge clk) disable iff (!rst_n) wb_ask |-> !rsp_full[rsv_core]);

  // the write-back that issues is of the core its slot was asked for
  core_t wb_ask_core_q;

  always_ff @(posedge clk) begin
    if (wb_ask) wb_ask_core_q <= rsv_core;
  end

  a_wb_slot_core :
  assert property (@(posedge clk) disable iff (!rst_n) wb_take |-> wb_core == wb_ask_core_q);

  a_need_room :
  assert property (@(posedge clk) disable iff (!rst_n) slot_need_issue |-> !slot_need_full);

  a_no_slot_no_answer :
  assert property (@(posedge clk) disable iff (!rst_n) p2_no_slot |=> !p3_rsp_write);

  a_ask_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rsv_valid));

  a_no_take_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_valid |-> src_take == '0);

  a_no_take_tag_write :
  assert property (@(posedge clk) disable iff (!rst_n) tag_wr_q |-> !issue);

  a_no_take_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p1_hold |-> !issue);

  // pipeline
  a_hold_clears :
  assert property (@(posedge clk) disable iff (!rst_n) p1_hold |-> ##3 !p1_hold || !p1_valid_q
      || p2_valid_q || p3_valid_q || p4_valid_q);

  a_sets_apart_23 :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid_q && p3_valid_q |-> p2_set != p3_set_q);

  a_sets_apart_24 :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid_q && p4_valid_q |-> p2_set != p4_set_q);

  a_sets_apart_34 :
  assert property (@(posedge clk) disable iff (!rst_n)
      p3_valid_q && p4_valid_q |-> p3_set_q != p4_set_q);

  a_one_way_hit :
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid_q |-> $onehot0(p1_match));

  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_valid |-> !p2_dir_wr);

  // one event per decoded pass, none for a poison update
  a_event_per_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid_q && p2_kind != PASS_POISON |-> dec_evt_valid);

  a_event_out :
  assert property (@(posedge clk) disable iff (!rst_n) p2_valid_q && dec_evt_valid |=> evt_valid);

  a_event_kind :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> !$isunknown(
      evt_kind
  ) && evt_kind != EVT_NONE);

  // every uncorrectable read finds a free poison slot
  a_poison_room :
  assert property (@(posedge clk) disable iff (!rst_n) poison_new |-> !poison_full);

  // outputs of P4
  a_wbb_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) p2_valid_q && dec_wbb_write |-> wbb_gnt);

  a_wbb_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid_q && dec_wbb_write |-> ##2 wbb_wr_valid);

  a_rsp_write_or_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_wr_valid && rsp_cancel_valid));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rsp_wr_valid, rsp_cancel_valid, wbb_wr_valid, fwd_data_valid, err_valid}
  ));

endmodule
