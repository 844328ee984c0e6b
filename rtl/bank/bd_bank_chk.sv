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
    input logic poison_full,
    // tag write register
    input logic p0_open,
    input logic tag_ram_rd,
    input logic tag_ram_we,
    input set_t tag_ram_set,
    input tag_t [NUM_WAYS-1:0] tag_ram_tags,
    input logic tw_valid_q,
    input logic tag_load,
    input set_t tag_load_set,
    input tag_t [NUM_WAYS-1:0] tag_load_tags,
    input set_t p0_set,
    input set_t p1_set,
    input tag_t [NUM_WAYS-1:0] p1_tags,
    // fill order
    input logic fill_valid,
    input logic fill_aged_q,
    input logic fill_take,
    input logic new_valid,
    input logic mid_valid,
    input logic new_take,
    input logic poison_take,
    input logic share_promote,
    // cancelled requests
    input logic cancel,
    input logic p1_dead_q,
    input logic p1_ask,
    input logic p2_dead,
    input logic evt_p2_valid,
    input logic lru_touch,
    input logic data_req,
    input logic wbb_req,
    input logic p4_rsv_q
);

  typedef tag_t [NUM_WAYS-1:0] tag_set_t;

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

  // the tag array's one port: a write of the tag write register takes no P0 read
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
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid_q && dec_evt_valid && !p2_dead |=> evt_valid);

  a_event_kind :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> !$isunknown(
      evt_kind
  ) && evt_kind != EVT_NONE);

  // every uncorrectable read finds a free poison slot
  a_poison_room :
  assert property (@(posedge clk) disable iff (!rst_n) poison_new |-> !poison_full);

  // Tag write register. The shadow holds each set's tags as the last fill
  // wrote them in P2 since the reset (a set no fill wrote is unknown: its
  // ways are all invalid). The array's own shadow follows its writes.
  tag_set_t tag_shadow_q[NUM_SETS];
  tag_set_t tag_ram_q[NUM_SETS];
  logic [NUM_SETS-1:0] tag_known_q;

  always_ff @(posedge clk) begin
    if (!rst_n) tag_known_q <= '0;
    else if (tag_load) tag_known_q[tag_load_set] <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (tag_load) tag_shadow_q[tag_load_set] <= tag_load_tags;
    if (tag_ram_we) tag_ram_q[tag_ram_set] <= tag_ram_tags;
  end

  a_tag_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(tag_ram_rd && tag_ram_we))
  else $error("bank tag array read and written in one cycle");

  // the older tags go to the array in the cycle the newer ones take the register
  a_tag_reg_kept :
  assert property (@(posedge clk) disable iff (!rst_n) tag_load && tw_valid_q |-> tag_ram_we);

  // the register goes to the array in the first cycle in which P0 issues nothing
  a_tag_reg_drains :
  assert property (@(posedge clk) disable iff (!rst_n) tw_valid_q && !issue |-> tag_ram_we);

  a_tag_ram_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !tw_valid_q |-> !tag_ram_we);

  // Only a fill reaching P2 with the register loaded closes P0 for the tags.
  // The sampled rst_n leaves out the edge at which the reset ends.
  a_tag_close_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !p0_open && !sweep_valid && !(p1_valid_q && p1_hold) |-> tag_load && tw_valid_q);

  a_tag_reg_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      tw_valid_q && tag_known_q[tag_ram_set] |-> tag_ram_tags === tag_shadow_q[tag_ram_set])
  else $error("bank tag write register holds stale tags of set %0d", tag_ram_set);

  // a read of the array that nothing bypasses finds the set's last tags there
  a_tag_array_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && tag_known_q[p0_set] && !(tw_valid_q && tag_ram_set == p0_set) &&
      !(tag_load && tag_load_set == p0_set) |-> tag_ram_q[p0_set] === tag_shadow_q[p0_set])
  else $error("bank tag array read of set %0d misses a fill's tags", p0_set);

  // what P1 compares with, unless a fill of its set is in P2 (that one holds it)
  a_tag_view :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_valid_q && tag_known_q[p1_set] && !(tag_load && tag_load_set == p1_set) |->
      p1_tags === tag_shadow_q[p1_set])
  else $error("bank P1 tags of set %0d differ from the array and the register", p1_set);

  // Fill order: a fill in its first cycle on offer yields only to a new
  // request (or a poison update, above it), and from its second cycle only a
  // new request promoted by its share goes ahead of it.
  a_fill_first_yields :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && !fill_aged_q && issue && !fill_take |-> new_take || poison_take);

  a_fill_yields :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && !fill_aged_q && issue && new_valid && !mid_valid |-> new_take)
  else $error("bank fill in its first cycle on offer went ahead of a new request");

  a_fill_aged_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && fill_aged_q && !share_promote |-> !new_take);

  a_fill_waits_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && new_take ##1 fill_valid |-> !new_take)
  else $error("bank fill passed over for new requests twice");

  // Cancel comes only in the cycle after a new request was taken, and kills
  // it: the pass changes nothing and gives back in P4 the slot it holds.
  a_cancel_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) cancel |-> $past(new_take))
  else $error("bank cancel with no new request taken in the cycle before");

  a_cancel_kills :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel |=> (p2_valid_q && p2_dead) || (p1_valid_q && p1_dead_q));

  a_kill_no_ask :
  assert property (@(posedge clk) disable iff (!rst_n) p1_ask |-> !cancel && !p1_dead_q);

  a_kill_no_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid_q && p2_dead |-> !evt_p2_valid ##1 !evt_valid)
  else $error("bank killed pass made an event");

  a_kill_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid_q && p2_dead |-> !p2_dir_wr && !lru_touch && !data_req && !wbb_req);

  a_kill_no_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid_q && p2_dead |-> ##2 !rsp_wr_valid && !wbb_wr_valid && !fwd_data_valid &&
      (p4_rsv_q == rsp_cancel_valid));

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
