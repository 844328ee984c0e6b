module bd_rac_backoff
  import bd_pkg::*;
#(
    localparam int DELAY_W = $clog2(BACKOFF_CAP) + 1
) (
    input logic clk,
    input logic rst_n,
    input cluster_t seed,
    input logic [7:0] base,
    input logic [ATTEMPT_W-1:0] attempt,
    input logic escalated,
    output logic [DELAY_W-1:0] delay
);

  localparam int LFSR_W = 16;
  localparam int SHIFT_W = 8 + (1 << ATTEMPT_W);

  logic [LFSR_W-1:0] lfsr_q;
  logic feedback;
  logic [ATTEMPT_W-1:0] doublings;
  logic [SHIFT_W-1:0] scaled;
  logic [DELAY_W-1:0] window;
  // verilator lint_off UNUSEDSIGNAL
  // the low half is the fraction of a cycle and is dropped
  logic [LFSR_W+DELAY_W-1:0] product;
  // verilator lint_on UNUSEDSIGNAL

  // x^16 + x^14 + x^13 + x^11 + 1
  assign feedback = lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10];

  always_ff @(posedge clk) begin
    if (!rst_n) lfsr_q <= 16'hACE1 ^ LFSR_W'(seed);
    else lfsr_q <= {lfsr_q[LFSR_W-2:0], feedback};
  end

  // window doubles from the base per attempt after the first retry
  assign doublings = attempt - 1'b1;
  assign scaled = SHIFT_W'(base) << doublings;

  always_comb begin
    if (escalated) window = DELAY_W'(base);
    else if (scaled > SHIFT_W'(BACKOFF_CAP)) window = DELAY_W'(BACKOFF_CAP);
    else window = DELAY_W'(scaled);
    if (window == '0) window = DELAY_W'(1);
  end

  // uniform in 1 .. window by scaling the lfsr, so no divider is needed
  assign product = LFSR_W'(lfsr_q) * window;
  assign delay   = product[LFSR_W+:DELAY_W] + 1'b1;

endmodule
