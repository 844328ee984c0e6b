module bd_bank
  import bd_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic clk,
    input logic rst_n,
    bd_init_if.user init,
    bd_cfg_if.user cfg,
    bd_req_if.dst new_req,
    bd_pass_if.dst fill,
    bd_pass_if.dst done,
    bd_pass_if.dst fwd,
    bd_pass_if.dst wb,
    bd_pass_if.dst replay,
    bd_lookup_if.bank lookup,
    bd_evt_if.bank evt,
    bd_rsp_if.writer rsp,
    bd_wbb_alloc_if.bank wbb,
    bd_fwd_data_if.bank fwd_data,
    bd_err_if.src err
);

  bd_bank_pipe_if pipe ();

  // P0 and P1
  bd_bank_front #(
      .BANK(BANK)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .init(init),
      .new_req(new_req),
      .fill(fill),
      .done(done),
      .fwd(fwd),
      .wb(wb),
      .replay(replay),
      .lookup(lookup),
      .rsp(rsp),
      .pipe(pipe.front)
  );

  // P2 to P4
  bd_bank_back u_back (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .pipe(pipe.back),
      .evt(evt),
      .rsp(rsp),
      .wbb(wbb),
      .fwd_data(fwd_data),
      .err(err)
  );

endmodule
