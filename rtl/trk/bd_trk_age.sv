module bd_trk_age
  import bd_pkg::*;
  import bd_trk_pkg::*;
#(
    parameter int SLOTS = NUM_SLOTS,
    parameter int BANKS = NUM_BANKS
) (
    input logic clk,
    input logic rst_n,
    input logic [SLOTS-1:0] insert[BANKS],
    output logic [SLOTS-1:0] older[SLOTS]
);

  logic [SLOTS-1:0] inserted;

  always_comb begin
    inserted = '0;
    for (int b = 0; b < BANKS; b++) inserted = inserted | insert[b];
  end

  // one flop per pair, set when the lower slot is older; a new slot becomes the youngest
  for (genvar i = 0; i < SLOTS; i++) begin : g_row
    for (genvar j = 0; j < SLOTS; j++) begin : g_col
      if (j > i) begin : g_pair
        logic pair_q;
        logic lower_bank_first;

        // two slots taken in one cycle come from different banks, and the lower bank goes first
        always_comb begin
          lower_bank_first = 1'b0;
          for (int b = 0; b < BANKS; b++) begin
            for (int c = b + 1; c < BANKS; c++) begin
              if (insert[b][i] && insert[c][j]) lower_bank_first = 1'b1;
            end
          end
        end

        always_ff @(posedge clk) begin
          if (!rst_n) pair_q <= 1'b1;
          else if (inserted[i] && inserted[j]) pair_q <= lower_bank_first;
          else if (inserted[j]) pair_q <= 1'b1;
          else if (inserted[i]) pair_q <= 1'b0;
        end

        assign older[i][j] = pair_q;
        assign older[j][i] = !pair_q;
      end else if (j == i) begin : g_self
        assign older[i][j] = 1'b0;
      end
    end
  end

endmodule
