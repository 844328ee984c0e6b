module bd_ram_1r1w_chk #(
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic ren,
    input logic [ADDR_W-1:0] raddr,
    input logic wen,
    input logic [ADDR_W-1:0] waddr
);

  a_read_range :
  assert property (@(posedge clk) ren |-> 32'(raddr) < DEPTH)
  else $error("bd_ram_1r1w: read address %0d past depth %0d", raddr, DEPTH);

  a_write_range :
  assert property (@(posedge clk) wen |-> 32'(waddr) < DEPTH)
  else $error("bd_ram_1r1w: write address %0d past depth %0d", waddr, DEPTH);

endmodule
