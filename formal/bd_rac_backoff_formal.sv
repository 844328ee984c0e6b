module bd_rac_backoff_formal
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cluster_t seed,
    input logic [7:0] base,
    input logic [ATTEMPT_W-1:0] attempt,
    input logic escalated
);

  localparam int DELAY_W = $clog2(BACKOFF_CAP) + 1;
  localparam int SHIFT_W = 8 + (1 << ATTEMPT_W);

  logic [DELAY_W-1:0] delay;

  bd_rac_backoff u_backoff (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .base(base),
      .attempt(attempt),
      .escalated(escalated),
      .delay(delay)
  );

  // the window of the attempt, written from the rule: the base doubled per
  // retry after the first, capped, and the base alone once escalated
  logic [SHIFT_W-1:0] doubled;
  logic [SHIFT_W-1:0] window;

  always_comb begin
    doubled = SHIFT_W'(base) << (attempt - 1'b1);
    if (escalated) window = SHIFT_W'(base);
    else if (doubled > SHIFT_W'(BACKOFF_CAP)) window = SHIFT_W'(BACKOFF_CAP);
    else window = doubled;
    if (window == '0) window = SHIFT_W'(1);
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q && rst_n) begin
      assert (delay != '0);
      assert (SHIFT_W'(delay) <= window);
      assert (delay <= DELAY_W'(BACKOFF_CAP));
      cover (window == SHIFT_W'(BACKOFF_CAP) && delay > DELAY_W'(BACKOFF_CAP / 2));
      cover (window > SHIFT_W'(1) && SHIFT_W'(delay) == window);
      cover (escalated && attempt == '1 && SHIFT_W'(delay) == window);
    end
  end

endmodule
