module bd_secded_dec
  import bd_pkg::*;
(
    input logic [CODEWORD_W-1:0] codeword,
    output logic [WORD_W-1:0] data,
    output logic single_error,
    output logic double_error,
    output logic [ECC_W-1:0] syndrome
);

  // same rows as the encoder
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

  logic [WORD_W-1:0] received;
  logic [ECC_W-1:0] check;
  logic [WORD_W-1:0] flip;
  logic check_bit_error;

  assign received = codeword[WORD_W-1:0];
  assign check = codeword[CODEWORD_W-1:WORD_W];

  always_comb begin
    for (int r = 0; r < ECC_W; r++) syndrome[r] = ^(received & ROW_MASK[r]) ^ check[r];
  end

  // data bit whose column equals the syndrome
  always_comb begin
    for (int j = 0; j < WORD_W; j++) begin
      logic [ECC_W-1:0] column;
      for (int r = 0; r < ECC_W; r++) column[r] = ROW_MASK[r][j];
      flip[j] = (syndrome == column);
    end
  end

  assign check_bit_error = $onehot(syndrome);
  assign single_error = (|flip) || check_bit_error;
  assign double_error = (syndrome != '0) && !single_error;
  assign data = received ^ flip;

endmodule
