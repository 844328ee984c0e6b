module bd_ram_sp_chk #(
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic en,
    input logic [ADDR_W-1:0] addr
);

  a_addr_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH)
  else $error("bd_ram_sp: address %0d past depth %0d", addr, DEPTH);

endmodule
