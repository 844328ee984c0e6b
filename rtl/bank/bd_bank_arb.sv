module bd_bank_arb
  import bd_pkg::*;
#(
    parameter int NUM_SRC = 7,
    parameter int SHARE_SRC = NUM_SRC - 1,
    parameter int SHARE_PERIOD = 8,
    localparam int SRC_W = $clog2(NUM_SRC)
) (
    input logic clk,
    input logic rst_n,
    input logic open,
    input logic [NUM_SRC-1:0] src_valid,
    input logic [NUM_SRC-1:0] src_rsv,
    input core_t [NUM_SRC-1:0] src_core,
    output logic [NUM_SRC-1:0] src_take,
    output logic rsv_valid,
    output core_t rsv_core,
    input logic rsv_grant,
    output logic issue,
    output logic [SRC_W-1:0] issue_src
);

  localparam int COUNT_W = $clog2(SHARE_PERIOD);
  localparam int NUM_PICK = 1 << SRC_W;

  logic [NUM_SRC-1:0] refused_q;
  logic [NUM_SRC-1:0] eligible;
  logic [COUNT_W-1:0] starve_q;
  logic promote;
  logic pick_valid;
  logic [SRC_W-1:0] pick;
  logic refuse;
  logic [NUM_PICK-1:0] rsv_pad;
  core_t [NUM_PICK-1:0] core_pad;

  // a source refused a response line sits out one cycle so the others can go
  assign eligible = src_valid & ~refused_q;
  assign promote  = eligible[SHARE_SRC] && (starve_q == COUNT_W'(SHARE_PERIOD - 1));

  always_comb begin
    pick = SRC_W'(SHARE_SRC);
    if (!promote) begin
      for (int s = NUM_SRC - 1; s >= 0; s--) begin
        if (eligible[s]) pick = SRC_W'(s);
      end
    end
  end

  assign pick_valid = eligible != '0;

  // reservation, selected over a power-of-two table so no pick reads past it
  assign rsv_pad = NUM_PICK'(src_rsv);
  assign core_pad = (NUM_PICK * CORE_W)'(src_core);
  assign rsv_valid = open && pick_valid && rsv_pad[pick];
  assign rsv_core = core_pad[pick];
  assign issue = open && pick_valid && (!rsv_pad[pick] || rsv_grant);
  assign refuse = rsv_valid && !rsv_grant;
  assign issue_src = pick;

  always_comb begin
    src_take = '0;
    src_take[pick] = issue;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused_q <= '0;
    end else begin
      refused_q <= '0;
      refused_q[pick] <= refuse;
    end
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
