module bd_fifo_chk #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 2,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  // fill level
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));
  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (count == COUNT_W'(DEPTH)) |-> !in_ready);
  a_empty_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !out_valid);
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && in_ready && !(out_valid && out_ready)) |=> count == $past(
      count
  ) + 1'b1);
  a_count_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && out_ready && !(in_valid && in_ready)) |=> count == $past(
      count
  ) - 1'b1);

  // output handshake
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> out_valid && $stable(
      out_data
  ));
  a_empty_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && in_ready && (count == '0)) |=> out_valid && (out_data == $past(
      in_data
  )));

endmodule

bind bd_fifo bd_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);
