module bd_rac
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bd_cfg_if.user cfg,
    bd_evt_if.listen evt[NUM_BANKS],
    bd_pass_if.src fill[NUM_BANKS],
    bd_fab_tx_if.src req_out,
    bd_fab_tx_if.src rsp_out,
    bd_line_hold_if.rac line_hold,
    bd_fab_rx_if.dst rsp_in,
    bd_fab_rx_if.dst dat_port,
    bd_fab_rx_if.dst dat_in,
    bd_rsp_if.writer rsp,
    bd_wake_if.rac wake,
    bd_err_if.src err_dat,
    bd_err_if.src err_rsp
);

  bd_rac_state_if state ();
  bd_rac_ans_if ans ();
  bd_rac_fin_if fin ();

  bd_rac_req u_req (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .evt(evt),
      .req_out(req_out),
      .ans(ans),
      .fin(fin),
      .state(state)
  );

  bd_rac_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .dat_port(dat_port),
      .rsp_in(rsp_in),
      .dat_in(dat_in),
      .state(state),
      .fin(fin),
      .ans(ans),
      .err_dat(err_dat),
      .err_rsp(err_rsp)
  );

  bd_rac_fill u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .evt(evt),
      .fill(fill),
      .rsp_out(rsp_out),
      .hold(line_hold),
      .rsp(rsp),
      .wake(wake),
      .state(state),
      .ans(ans),
      .fin(fin)
  );

  // flat views, read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic ev_valid[NUM_BANKS];
  bank_evt_t ev[NUM_BANKS];
  logic [NUM_BANKS-1:0] fill_valid;
  logic fill_ready[NUM_BANKS];
  pass_t fill_pass[NUM_BANKS];
  // verilator lint_on UNUSEDSIGNAL

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_view
    assign ev_valid[b] = evt[b].valid;
    assign ev[b] = evt[b].evt;
    assign fill_valid[b] = fill[b].valid;
    assign fill_ready[b] = fill[b].ready;
    assign fill_pass[b] = fill[b].pass;
  end


endmodule
