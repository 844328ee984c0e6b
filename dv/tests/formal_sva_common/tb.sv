module tb;
  import bd_unit_pkg::*;

  localparam int CYCLES = 20000;
  localparam int WIDTH = 8;

  logic clk;
  logic rst_n;

  initial run_clock(clk);

  // queues of depth 3 and 4, arbiters of 4 and 5 with and without hold
  logic [1:0] in_valid;
  logic [1:0] in_ready;
  logic [1:0][WIDTH-1:0] in_data;
  logic [1:0] out_valid;
  logic [1:0] out_ready;
  logic [1:0][WIDTH-1:0] out_data;
  logic [1:0] out_ready_bias;

  for (genvar q = 0; q < 2; q++) begin : g_fifo
    bd_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(q + 3)
    ) u_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid[q]),
        .in_ready(in_ready[q]),
        .in_data(in_data[q]),
        .out_valid(out_valid[q]),
        .out_ready(out_ready[q]),
        .out_data(out_data[q]),
        .count()
    );
  end

  logic [3:0] req4;
  logic [3:0] gnt4;
  logic [1:0] idx4;
  logic valid4;
  logic [4:0] req5;
  logic [4:0] gnt5;
  logic [2:0] idx5;
  logic valid5;
  logic [1:0] advance;

  bd_rr_arb #(
      .N(4)
  ) u_arb4 (
      .clk(clk),
      .rst_n(rst_n),
      .req(req4),
      .advance(advance[0]),
      .gnt(gnt4),
      .gnt_idx(idx4),
      .gnt_valid(valid4)
  );

  bd_rr_arb #(
      .N(5),
      .HOLD(1'b1)
  ) u_arb5 (
      .clk(clk),
      .rst_n(rst_n),
      .req(req5),
      .advance(advance[1]),
      .gnt(gnt5),
      .gnt_idx(idx5),
      .gnt_valid(valid5)
  );

  // random traffic; a requester keeps asking until its grant is used
  int pops = 0;
  int grants = 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= '0;
      req4 <= '0;
      req5 <= '0;
    end else begin
      for (int q = 0; q < 2; q++) begin
        if (!in_valid[q] || in_ready[q]) begin
          in_valid[q] <= 1'($urandom_range(0, 2) != 0);
          in_data[q] <= WIDTH'($urandom());
        end
        if (out_valid[q] && out_ready[q]) pops <= pops + 1;
      end
      for (int i = 0; i < 4; i++) begin
        if (gnt4[i] && advance[0]) req4[i] <= 1'($urandom_range(0, 1));
        else if (!req4[i]) req4[i] <= 1'($urandom_range(0, 3) == 0);
      end
      for (int i = 0; i < 5; i++) begin
        if (gnt5[i] && advance[1]) req5[i] <= 1'($urandom_range(0, 1));
        else if (!req5[i]) req5[i] <= 1'($urandom_range(0, 3) == 0);
      end
      if ((valid4 && advance[0]) || (valid5 && advance[1])) grants <= grants + 1;
    end
  end

  always_comb begin
    for (int q = 0; q < 2; q++) out_ready[q] = out_ready_bias[q] ? 1'($urandom_range(0, 3) != 0) : 1'($urandom_range(0, 3) == 0);
  end

  // phases: advance always, then at random
  always_ff @(negedge clk) begin
    advance[0] <= ($time / 10 % 4000 < 2000) ? 1'b1 : 1'($urandom_range(0, 1));
    advance[1] <= ($time / 10 % 3000 < 1500) ? 1'b1 : 1'($urandom_range(0, 2) != 0);
    if ($time / 10 % 500 == 1) out_ready_bias <= 2'($urandom());
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    if (pops < 1000 || grants < 1000)
      fail($sformatf("too little traffic: %0d pops, %0d grants", pops, grants));
    finish("formal_sva_common", $sformatf("%0d pops, %0d grants", pops, grants));
  end

endmodule
