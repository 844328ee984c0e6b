module bd_bank_arb #(
    parameter  int NUM_SRC      = 7,
    parameter  int SHARE_SRC    = NUM_SRC - 1,
    parameter  int SHARE_PERIOD = 8,
    localparam int SRC_W        = $clog2(NUM_SRC)
) (
    input logic clk,
    input logic rst_n,
    input logic open,
    input logic [NUM_SRC-1:0] src_valid,
    output logic [NUM_SRC-1:0] src_take,
    output logic issue,
    output logic [SRC_W-1:0] issue_src
);

  localparam int COUNT_W = $clog2(SHARE_PERIOD);

  logic [COUNT_W-1:0] starve_q;
  logic promote;
  logic pick_valid;
  logic [SRC_W-1:0] pick;

  assign promote = src_valid[SHARE_SRC] && (starve_q == COUNT_W'(SHARE_PERIOD - 1));

  always_comb begin
    pick = SRC_W'(SHARE_SRC);
    if (!promote) begin
      for (int s = NUM_SRC - 1; s >= 0; s--) begin
        if (src_valid[s]) pick = SRC_W'(s);
      end
    end
  end

  assign pick_valid = src_valid != '0;
  assign issue = open && pick_valid;
  assign issue_src = pick;

  always_comb begin
    src_take = '0;
    src_take[pick] = issue;
  end

  // guaranteed share of the last source
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starve_q <= '0;
    end else if (!src_valid[SHARE_SRC] || src_take[SHARE_SRC]) begin
      starve_q <= '0;
    end else if (issue && starve_q != COUNT_W'(SHARE_PERIOD - 1)) begin
      starve_q <= starve_q + 1'b1;
    end
  end

endmodule
