module bd_core_ingress_chk
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_BANKS-1:0] bank_req_valid,
    input logic [NUM_BANKS-1:0] bank_req_ready,
    input core_req_t [NUM_BANKS-1:0] bank_req,
    input logic [NUM_BANKS-1:0] bank_from_port,
    input logic [NUM_BANKS-1:0] bank_cancel_q,
    input logic [NUM_BANKS-1:0] bank_wb_valid,
    input logic [NUM_BANKS-1:0] bank_wb_ready,
    input pass_t [NUM_BANKS-1:0] bank_wb_pass,
    input logic [NUM_BANKS-1:0] bank_wb_held,
    input core_vec_t given_back,
    input logic [NUM_CORES-1:0] trk_valid,
    input logic [NUM_CORES-1:0] trk_ready,
    input logic [NUM_CORES-1:0] fwd_valid,
    input logic [NUM_CORES-1:0] fwd_ready,
    input srsp_line_t [NUM_CORES-1:0] srsp_head,
    input logic [NUM_CORES-1:0] wb_wait_q,
    input logic [NUM_CORES-1:0] port_leave,
    input logic [NUM_CORES-1:0] port_good,
    input logic [NUM_CORES-1:0] port_drop,
    input logic [NUM_CORES-1:0] port_valid_q,
    input core_req_t [NUM_CORES-1:0] port_req,
    input logic [NUM_CORES-1:0] core_req_ready,
    input core_vec_t rsp_full,
    input logic [NUM_CORES-1:0][(1<<TXN_ID_W)-1:0] slot_valid_q
);

  // the bank picks see rsp_full and given_back a cycle late
  logic past_valid_q;
  core_vec_t rsp_full_q;
  core_vec_t given_back_q;
  logic [NUM_BANKS-1:0] wb_held_q;

  // offers and takes of the cycle before
  logic [NUM_BANKS-1:0] port_fail_q;
  logic [NUM_BANKS-1:0] take_fail_q;
  logic [NUM_BANKS-1:0] take_claim_q;
  logic [NUM_BANKS-1:0] take_drop_q;
  core_t [NUM_BANKS-1:0] take_core_q;
  core_req_t [NUM_BANKS-1:0] take_req_q;

  always_ff @(posedge clk) begin
    past_valid_q <= rst_n;
    rsp_full_q   <= rsp_full;
    given_back_q <= given_back;
    wb_held_q    <= bank_wb_held;
    for (int b = 0; b < NUM_BANKS; b++) begin
      port_fail_q[b] <= bank_from_port[b] && !port_good[bank_req[b].core];
      take_fail_q[b]  <= bank_req_valid[b] && bank_req_ready[b] && bank_from_port[b] &&
          !port_good[bank_req[b].core];
      take_claim_q[b] <= port_leave[bank_req[b].core];
      take_drop_q[b] <= port_drop[bank_req[b].core];
      take_core_q[b] <= bank_req[b].core;
      take_req_q[b] <= bank_req[b];
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    // A waiting core keeps its turn at the bank unless its response buffer filled or
    // the tracker gave back one of its replays, or unless its offer came from the
    // port register and failed the check there.
    a_req_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bank_req_valid[b] && !bank_req_ready[b]) |=> (bank_req_valid[b] &&
        bank_req[b].core == $past(
        bank_req[b].core
    )) || rsp_full_q[$past(
        bank_req[b].core
    )] || given_back_q[$past(
        bank_req[b].core
    )] || port_fail_q[b]);
    a_req_not_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bank_req_valid[b] && past_valid_q) |->
        !rsp_full_q[bank_req[b].core] && !given_back_q[bank_req[b].core]);
    // cancel exactly the requests taken from a port register whose check failed
    a_cancel_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q |-> bank_cancel_q[b] == take_fail_q[b]);
    // a cancelled request claimed no tracker entry and stays in its port register
    // unless it was refused there
    a_cancel_no_claim :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bank_cancel_q[b] && past_valid_q) |-> !take_claim_q[b]);
    a_cancel_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bank_cancel_q[b] && past_valid_q) |-> take_drop_q[b] ||
        (port_valid_q[take_core_q[b]] && port_req[take_core_q[b]] == take_req_q[b]));
    a_req_bank :
    assert property (@(posedge clk) disable iff (!rst_n) bank_req_valid[b] |-> (addr_bank(
        bank_req[b].addr
    ) == bank_t'(b)) && (bank_req[b].op != REQ_RSVD));
    // a write-back on offer stays unless its core fills and the bank holds no slot for it
    a_wb_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bank_wb_valid[b] && !bank_wb_ready[b]) |=> (bank_wb_valid[b] && $stable(
        bank_wb_pass[b]
    )) || (rsp_full_q[$past(
        bank_wb_pass[b].trk[TRK_W-1-:CORE_W]
    )] && !wb_held_q[b]));
    a_wb_held_stays :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_wb_held[b] |-> $past(bank_wb_valid[b]) && bank_wb_valid[b] && $stable(
        bank_wb_pass[b]
    ));
    a_wb_not_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_wb_valid[b] |-> !rsp_full_q[bank_wb_pass[b].trk[TRK_W-1-:CORE_W]] || wb_held_q[b]);
    a_wb_pass :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_wb_valid[b] |-> (bank_wb_pass[b].kind == PASS_WB) && $onehot(
        bank_wb_pass[b].cores
    ) && (addr_bank(
        bank_wb_pass[b].addr
    ) == bank_t'(b)) && bank_wb_pass[b].has_data && bank_wb_pass[b].dirty);
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    a_trk_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (trk_valid[c] && !trk_ready[c]) |=> trk_valid[c] && $stable(
        srsp_head[c]
    ));
    a_fwd_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (fwd_valid[c] && !fwd_ready[c]) |=> fwd_valid[c] && $stable(
        srsp_head[c]
    ));
    a_trk_route :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_valid[c] |-> (srsp_head[c].op == SRSP_GRANTACK) ||
        ((srsp_head[c].op inside {SRSP_SNPACK, SRSP_SNPACKDATA}) &&
        !srsp_head[c].tag[SNP_TAG_FWD_BIT]));
    a_fwd_route :
    assert property (@(posedge clk) disable iff (!rst_n)
        fwd_valid[c] |-> (srsp_head[c].op inside {SRSP_SNPACK, SRSP_SNPACKDATA}) &&
        srsp_head[c].tag[SNP_TAG_FWD_BIT]);
    a_core_field :
    assert property (@(posedge clk) disable iff (!rst_n)
        (trk_valid[c] || fwd_valid[c]) |-> srsp_head[c].core == core_t'(c));
    // nothing of a core passes a write-back that the bank has not finished
    a_wb_order :
    assert property (@(posedge clk) disable iff (!rst_n) wb_wait_q[c] |-> !trk_valid[c] && !fwd_valid[c]);
    a_alloc_from_port :
    assert property (@(posedge clk) disable iff (!rst_n) port_leave[c] |-> port_valid_q[c]);
    // the slot of an accepted ID is free, because its tracker entry was idle
    a_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_leave[c] |-> !slot_valid_q[c][port_req[c].id]);
    // the tracker marks an entry busy a cycle late, so one ID is never taken twice in a row
    a_alloc_spaced :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_leave[c] |=> !(port_leave[c] && (port_req[c].id == $past(
        port_req[c].id
    ))));
    a_closed_in_reset :
    assert property (@(posedge clk) !rst_n |-> !core_req_ready[c]);
  end

endmodule

bind bd_core_ingress bd_core_ingress_chk u_core_ingress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bank_req_valid(bank_req_valid),
    .bank_req_ready(bank_req_ready),
    .bank_req(bank_req),
    .bank_from_port(bank_from_port),
    .bank_cancel_q(bank_cancel_q),
    .bank_wb_valid(bank_wb_valid),
    .bank_wb_ready(bank_wb_ready),
    .bank_wb_pass(bank_wb_pass),
    .bank_wb_held(bank_wb_held),
    .given_back(trk_alloc.given_back),
    .trk_valid(trk_valid),
    .trk_ready(trk_ready),
    .fwd_valid(fwd_valid),
    .fwd_ready(fwd_ready),
    .srsp_head(srsp_head),
    .wb_wait_q(wb_wait_q),
    .port_leave(port_leave),
    .port_good(port_good),
    .port_drop(port_drop),
    .port_valid_q(port_valid_q),
    .port_req(port_req_q),
    .core_req_ready(core_req_ready),
    .rsp_full(rsp_full),
    .slot_valid_q(slot_valid_q)
);
