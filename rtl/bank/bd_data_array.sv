module bd_data_array
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bd_cfg_if.user cfg,
    input logic req_valid,
    input logic req_write,
    input logic [LINE_INDEX_W-1:0] req_index,
    input line_t req_data,
    input logic [BEATS-1:0] req_poison,
    output logic rsp_valid,
    output line_t rsp_data,
    output logic [BEATS-1:0] rsp_poison,
    output logic rsp_corrected,
    output logic rsp_uncorrected,
    output logic [WORDS_PER_LINE-1:0] rsp_corrected_words,
    output logic [WORDS_PER_LINE-1:0] rsp_uncorrected_words
);

  localparam int NUM_LINES = 1 << LINE_INDEX_W;
  localparam int POISON_COPIES = 3;
  localparam int POISON_W = BEATS * POISON_COPIES;
  localparam int ROW_W = LINE_ECC_W + POISON_W;
  localparam int WORDS_PER_BEAT = WORDS_PER_LINE / BEATS;

  logic [LINE_ECC_W-1:0] write_codewords;
  logic [ROW_W-1:0] write_row;
  logic [ROW_W-1:0] read_row;
  logic inject_armed_q;
  logic [1:0] inject_bits_q;
  logic inject_now;

  // error injection
  assign inject_now = req_valid && req_write && inject_armed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_armed_q <= 1'b0;
      inject_bits_q  <= '0;
    end else if (cfg.ecc_inject_valid) begin
      inject_armed_q <= 1'b1;
      inject_bits_q  <= cfg.ecc_inject_bits;
    end else if (inject_now) begin
      inject_armed_q <= 1'b0;
    end
  end

  // encode
  for (genvar w = 0; w < WORDS_PER_LINE; w++) begin : g_enc
    logic [CODEWORD_W-1:0] codeword;

    bd_secded_enc u_enc (
        .data(req_data[w*WORD_W+:WORD_W]),
        .codeword(codeword)
    );

    if (w == 0) begin : g_inject
      assign write_codewords[0+:CODEWORD_W] =
          codeword ^ CODEWORD_W'(inject_now ? inject_bits_q : 2'b00);
    end else begin : g_plain
      assign write_codewords[w*CODEWORD_W+:CODEWORD_W] = codeword;
    end
  end

  // each beat's poison bit is kept three times and voted on read
  assign write_row = {
    {POISON_COPIES{req_poison[1]}}, {POISON_COPIES{req_poison[0]}}, write_codewords
  };

  bd_ram_sp #(
      .DEPTH(NUM_LINES),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk(clk),
      .en(req_valid),
      .we(req_write),
      .addr(req_index),
      .wdata(write_row),
      .rdata(read_row)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) rsp_valid <= 1'b0;
    else rsp_valid <= req_valid && !req_write;
  end

  // decode in P3
  for (genvar w = 0; w < WORDS_PER_LINE; w++) begin : g_dec
    // the bank reports by word flags alone, so the syndrome stays inside
    // verilator lint_off UNUSEDSIGNAL
    logic [ECC_W-1:0] syndrome;
    // verilator lint_on UNUSEDSIGNAL

    bd_secded_dec u_dec (
        .codeword(read_row[w*CODEWORD_W+:CODEWORD_W]),
        .data(rsp_data[w*WORD_W+:WORD_W]),
        .single_error(rsp_corrected_words[w]),
        .double_error(rsp_uncorrected_words[w]),
        .syndrome(syndrome)
    );
  end

  for (genvar b = 0; b < BEATS; b++) begin : g_beat
    logic [POISON_COPIES-1:0] copies;
    logic stored;

    assign copies = read_row[LINE_ECC_W+b*POISON_COPIES+:POISON_COPIES];
    assign stored = (copies[0] && copies[1]) || (copies[0] && copies[2]) || (copies[1] && copies[2]);
    assign rsp_poison[b] = stored || (|rsp_uncorrected_words[b*WORDS_PER_BEAT+:WORDS_PER_BEAT]);
  end

  assign rsp_corrected   = |rsp_corrected_words;
  assign rsp_uncorrected = |rsp_uncorrected_words;

endmodule
