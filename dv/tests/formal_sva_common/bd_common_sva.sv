module bd_fifo_sva #(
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

  logic push;
  logic pop;
  logic [WIDTH-1:0] model[$];

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // reference queue
  always_ff @(posedge clk) begin
    if (!rst_n) model.delete();
    else begin
      if (pop && model.size() != 0) void'(model.pop_front());
      if (push) model.push_back(in_data);
    end
  end

  a_fifo_level :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) count == COUNT_W'(model.size()));
  a_fifo_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pop |-> model.size() != 0 && out_data == model[0]);
  a_fifo_passes :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      push ##1 (count == COUNT_W'(1)) |-> out_valid && out_data == $past(in_data));
  a_fifo_no_loss :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (count != '0) |-> out_valid);

endmodule

module bd_rr_arb_sva #(
    parameter  int N = 4,
    parameter  bit HOLD = 1'b0,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic advance,
    input logic [N-1:0] gnt,
    input logic [IDX_W-1:0] gnt_idx,
    input logic gnt_valid
);

  // grants used by others while a requester waits
  for (genvar i = 0; i < N; i++) begin : g_wait
    int passed;

    always_ff @(posedge clk) begin
      if (!rst_n || !req[i] || (gnt[i] && advance)) passed <= 0;
      else if (advance && gnt_valid) passed <= passed + 1;
    end

    a_arb_bound :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) passed <= N - 1);
    a_arb_served :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        (req[i] && passed == N - 1 && gnt_valid) |-> gnt[i]);
    // with every grant used, a waiting requester never waits N cycles
    a_arb_progress :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        (req[i] && !gnt[i] && advance) [* N - 1] |=> !(req[i] && !gnt[i] && advance));
  end

endmodule

bind bd_fifo bd_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_sva (.*);

bind bd_rr_arb bd_rr_arb_sva #(
    .N(N),
    .HOLD(HOLD)
) u_rr_arb_sva (.*);
