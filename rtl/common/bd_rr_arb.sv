module bd_rr_arb #(
    parameter int N = 4,
    parameter bit HOLD = 1'b0,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic advance,
    output logic [N-1:0] gnt,
    output logic [IDX_W-1:0] gnt_idx,
    output logic gnt_valid
);

  logic [IDX_W-1:0] next_q;
  logic held_q;
  logic [IDX_W-1:0] held_idx_q;
  logic keep;
  logic [IDX_W-1:0] first_any;
  logic [IDX_W-1:0] first_above;
  logic found_above;

  // lowest request at or above the pointer, else the lowest overall
  always_comb begin
    first_any   = '0;
    first_above = '0;
    found_above = 1'b0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req[i]) first_any = IDX_W'(i);
      if (req[i] && (IDX_W'(i) >= next_q)) begin
        first_above = IDX_W'(i);
        found_above = 1'b1;
      end
    end
  end

  // with HOLD, a grant that was not used stays put while its requester waits
  assign keep = HOLD && held_q && req[held_idx_q];
  assign gnt_valid = |req;
  assign gnt_idx = keep ? held_idx_q : found_above ? first_above : first_any;
  assign gnt = gnt_valid ? (N'(1) << gnt_idx) : '0;

  // pointer moves past the winner once its grant is used
  always_ff @(posedge clk) begin
    if (!rst_n) next_q <= '0;
    else if (advance && gnt_valid) next_q <= (gnt_idx == IDX_W'(N - 1)) ? '0 : gnt_idx + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      held_idx_q <= '0;
    end else begin
      held_q <= gnt_valid && !advance;
      held_idx_q <= gnt_idx;
    end
  end

endmodule
