module bd_regs_chk
  import bd_pkg::*;
(
    input logic clk,
    input logic apb_rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic inject_pulse_q
);

  a_no_ready_in_reset :
  assert property (@(posedge clk) !apb_rst_n |-> !apb_pready);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!apb_rst_n) apb_psel && !apb_penable |=> apb_psel && apb_penable);

  a_access_held :
  assert property (@(posedge clk) apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ));

  a_error_in_access :
  assert property (@(posedge clk) apb_pslverr |-> apb_psel && apb_penable && apb_pready);

  a_inject_pulse :
  assert property (@(posedge clk) disable iff (!apb_rst_n) inject_pulse_q |=> !inject_pulse_q);

endmodule
