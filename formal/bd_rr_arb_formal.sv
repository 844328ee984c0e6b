module bd_rr_arb_formal #(
    parameter  int N     = 4,
    parameter  bit HOLD  = 1'b0,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1,
    localparam int WAIT_W = $clog2(N + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic advance
);

  logic [N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic gnt_valid;

  bd_rr_arb #(
      .N(N),
      .HOLD(HOLD)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .advance(advance),
      .gnt(gnt),
      .gnt_idx(gnt_idx),
      .gnt_valid(gnt_valid)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_n);

  // grant shape
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (gnt_valid == (req != '0));
      assert ((gnt & ~req) == '0);
      assert (!gnt_valid || gnt == (N'(1) << gnt_idx));
    end
  end

  // grants used by others while a requester waits, at most N - 1
  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [WAIT_W-1:0] passed_q;
    logic waiting_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting_q <= 1'b0;
        passed_q  <= '0;
      end else if (!req[i] || (gnt[i] && advance)) begin
        waiting_q <= 1'b0;
        passed_q  <= '0;
      end else begin
        waiting_q <= 1'b1;
        if (advance && gnt_valid && (passed_q != WAIT_W'(N))) passed_q <= passed_q + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (started_q && rst_n) begin
        assert (passed_q <= WAIT_W'(N - 1));
        cover (waiting_q && req[i] && gnt[i] && advance && passed_q == WAIT_W'(N - 1));
      end
    end
  end

endmodule
