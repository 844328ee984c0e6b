module bd_secded_enc
  import bd_pkg::*;
(
    input logic [WORD_W-1:0] data,
    output logic [CODEWORD_W-1:0] codeword
);

  // hsiao (72,64) rows: which data bits feed each check bit
  localparam logic [WORD_W-1:0] ROW_MASK[ECC_W] = '{
      64'hf104_2258_44b1_2cb7,
      64'he308_44a8_8952_555b,
      64'hc710_8931_1264_9a6d,
      64'h8f21_11c2_2388_e38e,
      64'h1f42_1e04_3c0f_03f0,
      64'h3e83_e007_c00f_fc00,
      64'h7cfc_0007_fff0_0000,
      64'hf8ff_fff8_0000_0000
  };

  logic [ECC_W-1:0] check;

  always_comb begin
    for (int r = 0; r < ECC_W; r++) check[r] = ^(data & ROW_MASK[r]);
  end

  assign codeword = {check, data};

endmodule
