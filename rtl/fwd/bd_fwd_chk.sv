module bd_fwd_chk
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fwd_in_ready,
    input logic [NUM_FWD-1:0] free_vec,
    input logic [NUM_BANKS-1:0] pass_valid,
    input logic pass_ready[NUM_BANKS],
    input pass_t pass_out,
    input logic [NUM_CORES-1:0] snp_valid,
    input logic snp_ready[NUM_CORES],
    input snoop_t [NUM_CORES-1:0] snp_msg,
    input logic dat_valid,
    input logic dat_ready,
    input fab_hdr_t dat_hdr,
    input line_t dat_data,
    input logic rsp_valid,
    input logic rsp_ready,
    input fab_hdr_t rsp_hdr,
    input logic wbb_req,
    input logic wbb_rsp_valid,
    input logic err_valid,
    input err_src_e err_source,
    input syndrome_e err_syndrome
);

  logic wbb_out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) wbb_out_q <= 1'b0;
    else if (wbb_req) wbb_out_q <= 1'b1;
    else if (wbb_rsp_valid) wbb_out_q <= 1'b0;
  end

  // intake stops only when every entry is busy or a report is pending
  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_in_ready |-> free_vec != '0);

  a_full_stalls :
  assert property (@(posedge clk) disable iff (!rst_n) free_vec == '0 |-> !fwd_in_ready);

  a_pass_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pass_valid));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_pass_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid[b] && !pass_ready[b] |=> pass_valid[b] && $stable(
        pass_out
    ));

    a_pass_bank :
    assert property (@(posedge clk) disable iff (!rst_n) pass_valid[b] |-> addr_bank(
        pass_out.addr
    ) == BANK_W'(b) && (pass_out.kind == PASS_FWD || pass_out.kind == PASS_FWDDONE));
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    a_snp_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      snp_valid[c] && !snp_ready[c] |=> snp_valid[c] && $stable(
        snp_msg[c]
    ));

    a_snp_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
      snp_valid[c] |-> snp_msg[c].tag[SNP_TAG_FWD_BIT] && snp_msg[c].core == CORE_W'(c));
  end

  a_dat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_valid && !dat_ready |=> dat_valid && $stable(
      dat_hdr
  ) && $stable(
      dat_data
  ));

  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_hdr
  ));

  a_rsp_home :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid |-> rsp_hdr.dst == HOME_NODE && msg_vnet(
      rsp_hdr.msg_type
  ) == VNET_RSP);

  a_one_wbb_read :
  assert property (@(posedge clk) disable iff (!rst_n) wbb_req |-> !wbb_out_q);

  a_err_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_valid |-> err_source == ERR_SRC_FWD && err_syndrome != SYN_NONE);

endmodule

bind bd_fwd bd_fwd_chk u_bd_fwd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fwd_in_ready(fwd_in.ready),
    .free_vec(free_vec),
    .pass_valid(pass_valid),
    .pass_ready(pass_ready),
    .pass_out(pass_out),
    .snp_valid(snp_valid),
    .snp_ready(snp_ready),
    .snp_msg(snp_msg),
    .dat_valid(dat_out.valid),
    .dat_ready(dat_out.ready),
    .dat_hdr(dat_out.hdr),
    .dat_data(dat_out.data),
    .rsp_valid(rsp_out.valid),
    .rsp_ready(rsp_out.ready),
    .rsp_hdr(rsp_out.hdr),
    .wbb_req(wbb_rd.req),
    .wbb_rsp_valid(wbb_rd.rsp_valid),
    .err_valid(err.valid),
    .err_source(err.rec.source),
    .err_syndrome(err.rec.syndrome)
);
