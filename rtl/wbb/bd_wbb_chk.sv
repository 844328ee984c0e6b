module bd_wbb_chk
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_BANKS-1:0] gnt,
    input wbb_idx_t gnt_idx[NUM_BANKS],
    input logic alloc_req[NUM_BANKS],
    input logic alloc_wr[NUM_BANKS],
    input logic [NUM_BANKS-1:0] claim_q,
    input logic rd_req,
    input logic rd_rsp_valid,
    input logic rd_hit,
    input logic dat_valid,
    input logic dat_ready,
    input fab_hdr_t dat_hdr,
    input line_t dat_data,
    input logic dat_poison,
    input logic rsp_in_ready,
    input logic retire,
    input logic err_valid,
    input err_src_e err_source,
    input syndrome_e err_syndrome
);

  // forward reads outstanding
  logic [1:0] reads_q;

  always_ff @(posedge clk) begin
    if (!rst_n) reads_q <= '0;
    else reads_q <= reads_q + 2'(rd_req) - 2'(rd_rsp_valid);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_gnt_on_req :
    assert property (@(posedge clk) disable iff (!rst_n) gnt[b] |-> alloc_req[b]);

    a_wr_after_claim :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_wr[b] |-> claim_q[b]);

    for (genvar c = b + 1; c < NUM_BANKS; c++) begin : g_other
      a_gnt_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        gnt[b] && gnt[c] |-> gnt_idx[b] != gnt_idx[c]);
    end
  end

  a_putm_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_valid && !dat_ready |=> dat_valid && $stable(
      dat_hdr
  ) && $stable(
      dat_data
  ) && $stable(
      dat_poison
  ));

  a_putm_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_valid |-> dat_hdr.msg_type == MSG_PUTM && dat_hdr.dst == HOME_NODE && dat_hdr.dirty);

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> reads_q != '0);

  a_hit_answered :
  assert property (@(posedge clk) disable iff (!rst_n) rd_hit |-> rd_rsp_valid);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> reads_q == '0 || rd_rsp_valid);

  a_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_in_ready);

  a_retire_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(retire));

  a_err_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_valid |-> err_source == ERR_SRC_WBB && err_syndrome != SYN_NONE);

endmodule

bind bd_wbb bd_wbb_chk u_bd_wbb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gnt(gnt),
    .gnt_idx(gnt_idx),
    .alloc_req(alloc_req),
    .alloc_wr(alloc_wr),
    .claim_q(claim_q),
    .rd_req(rd.req),
    .rd_rsp_valid(rd.rsp_valid),
    .rd_hit(rd.hit),
    .dat_valid(dat_out.valid),
    .dat_ready(dat_out.ready),
    .dat_hdr(dat_out.hdr),
    .dat_data(dat_out.data),
    .dat_poison(dat_out.poison),
    .rsp_in_ready(rsp_in.ready),
    .retire(wake.wbb_retire),
    .err_valid(err.valid),
    .err_source(err.rec.source),
    .err_syndrome(err.rec.syndrome)
);
