module bd_fifo_formal #(
    parameter  int WIDTH   = 4,
    parameter  int DEPTH   = 3,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic out_ready,
    input logic follow
);

  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  bd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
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

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_n);

  // one push, picked by the solver, is followed through the queue
  logic tracking_q;
  logic [WIDTH-1:0] value_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [COUNT_W:0] pushes_q;
  logic [COUNT_W:0] pops_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      value_q <= '0;
      ahead_q <= '0;
    end else if (!tracking_q) begin
      if (push && follow) begin
        tracking_q <= 1'b1;
        value_q <= in_data;
        ahead_q <= count - COUNT_W'(pop);
      end
    end else if (pop) begin
      if (ahead_q == '0) tracking_q <= 1'b0;
      else ahead_q <= ahead_q - 1'b1;
    end
  end

  // order and data of the followed entry
  always_ff @(posedge clk) begin
    if (started_q && rst_n && tracking_q) begin
      assert (ahead_q < count);
      if (pop && ahead_q == '0) assert (out_data == value_q);
    end
  end

  // fill level against the handshakes
  logic [COUNT_W-1:0] level_q;

  always_ff @(posedge clk) begin
    if (!rst_n) level_q <= '0;
    else level_q <= level_q + COUNT_W'(push) - COUNT_W'(pop);
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (count == level_q);
      assert (count <= COUNT_W'(DEPTH));
      assert (out_valid == (count != '0));
      assert (in_ready == (count != COUNT_W'(DEPTH)));
    end
  end

  // reachability
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (tracking_q && pop && ahead_q == COUNT_W'(DEPTH - 1));
      cover (count == COUNT_W'(DEPTH) && pop && in_valid);
    end
  end

endmodule
