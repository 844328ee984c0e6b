module tb;
  import bd_pkg::*;
  import bd_unit_pkg::*;

  localparam int RANDOM_WORDS = 2000;
  localparam int PAIR_WORDS = 8;
  localparam int RANDOM_PAIRS = 20000;

  logic [WORD_W-1:0] enc_data;
  logic [CODEWORD_W-1:0] enc_codeword;
  logic [CODEWORD_W-1:0] dec_codeword;
  logic [WORD_W-1:0] dec_data;
  logic dec_single;
  logic dec_double;
  logic [ECC_W-1:0] dec_syndrome;

  logic [ECC_W-1:0] column[CODEWORD_W];
  int checks;

  bd_secded_enc u_enc (
      .data(enc_data),
      .codeword(enc_codeword)
  );

  bd_secded_dec u_dec (
      .codeword(dec_codeword),
      .data(dec_data),
      .single_error(dec_single),
      .double_error(dec_double),
      .syndrome(dec_syndrome)
  );

  // reference H: every weight-3 column in rising order, then the
  // eight rotations of 8'b0001_1111, then the identity for the check bits
  function automatic void build_columns();
    int j;
    j = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 3) begin
        column[j] = ECC_W'(value);
        j++;
      end
    end
    for (int k = 0; k < 8; k++) begin
      logic [15:0] doubled;
      doubled   = {8'h1f, 8'h1f} << k;
      column[j] = doubled[15:8];
      j++;
    end
    for (int r = 0; r < ECC_W; r++) column[WORD_W+r] = ECC_W'(1) << r;
  endfunction

  function automatic logic [ECC_W-1:0] ref_check(input logic [WORD_W-1:0] data);
    logic [ECC_W-1:0] check;
    check = '0;
    for (int j = 0; j < WORD_W; j++) if (data[j]) check ^= column[j];
    return check;
  endfunction

  function automatic logic [WORD_W-1:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  task automatic check_encode(input logic [WORD_W-1:0] data);
    enc_data = data;
    #1;
    checks++;
    if (enc_codeword !== {ref_check(data), data})
      fail($sformatf("encode %h gave %h, reference %h", data, enc_codeword, {ref_check(data), data}
           ));
  endtask

  task automatic check_decode(input logic [WORD_W-1:0] data, input int flip_a, input int flip_b);
    logic [CODEWORD_W-1:0] word;
    logic [ECC_W-1:0] expect_syndrome;
    word = {ref_check(data), data};
    expect_syndrome = '0;
    if (flip_a >= 0) begin
      word[flip_a] = !word[flip_a];
      expect_syndrome ^= column[flip_a];
    end
    if (flip_b >= 0) begin
      word[flip_b] = !word[flip_b];
      expect_syndrome ^= column[flip_b];
    end
    dec_codeword = word;
    #1;
    checks++;
    if (dec_syndrome !== expect_syndrome)
      fail($sformatf(
           "syndrome %h for flips %0d %0d, reference %h",
           dec_syndrome,
           flip_a,
           flip_b,
           expect_syndrome
           ));
    if (flip_b >= 0) begin
      if (dec_double !== 1'b1 || dec_single !== 1'b0)
        fail($sformatf(
             "double flip %0d %0d of %h: single %b double %b",
             flip_a,
             flip_b,
             data,
             dec_single,
             dec_double
             ));
    end else begin
      if (dec_data !== data)
        fail($sformatf("flip %0d of %h decoded as %h", flip_a, data, dec_data));
      if (dec_single !== (flip_a >= 0) || dec_double !== 1'b0)
        fail($sformatf("flip %0d of %h: single %b double %b", flip_a, data, dec_single, dec_double
             ));
    end
  endtask

  initial begin
    checks = 0;
    build_columns();

    // the reference itself must be a hsiao code
    for (int a = 0; a < CODEWORD_W; a++) begin
      if ($countones(column[a]) % 2 != 1) fail($sformatf("column %0d has even weight", a));
      for (int b = a + 1; b < CODEWORD_W; b++)
      if (column[a] == column[b]) fail($sformatf("columns %0d and %0d repeat", a, b));
    end

    // encoder
    check_encode('0);
    check_encode('1);
    for (int j = 0; j < WORD_W; j++) check_encode(WORD_W'(1) << j);
    for (int n = 0; n < RANDOM_WORDS; n++) check_encode(random_word());

    // clean words and every single flip
    for (int n = 0; n < RANDOM_WORDS / 10; n++) begin
      logic [WORD_W-1:0] data;
      data = (n == 0) ? '0 : (n == 1) ? '1 : random_word();
      check_decode(data, -1, -1);
      for (int a = 0; a < CODEWORD_W; a++) check_decode(data, a, -1);
    end

    // every double flip on a few words, random pairs on many
    for (int n = 0; n < PAIR_WORDS; n++) begin
      logic [WORD_W-1:0] data;
      data = (n == 0) ? '0 : random_word();
      for (int a = 0; a < CODEWORD_W; a++)
      for (int b = a + 1; b < CODEWORD_W; b++) check_decode(data, a, b);
    end
    for (int n = 0; n < RANDOM_PAIRS; n++) begin
      int a;
      int b;
      a = $urandom_range(CODEWORD_W - 1);
      b = $urandom_range(CODEWORD_W - 2);
      if (b >= a) b++;
      check_decode(random_word(), a, b);
    end

    finish("ecc", $sformatf("%0d checks", checks));
  end

endmodule
