// cover points of the data array decoders, by beat
module bd_cover_ecc
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rsp_valid,
    input logic [WORDS_PER_LINE-1:0] rsp_corrected_words,
    input logic [WORDS_PER_LINE-1:0] rsp_uncorrected_words
);

  localparam int WORDS_PER_BEAT = WORDS_PER_LINE / BEATS;

  logic [BEATS-1:0] single_error;
  logic [BEATS-1:0] double_error;

  always_comb begin
    for (int b = 0; b < BEATS; b++) begin
      single_error[b] = rsp_valid && |rsp_corrected_words[b*WORDS_PER_BEAT+:WORDS_PER_BEAT];
      double_error[b] = rsp_valid && |rsp_uncorrected_words[b*WORDS_PER_BEAT+:WORDS_PER_BEAT];
    end
  end

  c_ecc_single_beat0 :
  cover property (@(posedge clk) disable iff (!rst_n) single_error[0]);
  c_ecc_single_beat1 :
  cover property (@(posedge clk) disable iff (!rst_n) single_error[1]);
  c_ecc_double_beat0 :
  cover property (@(posedge clk) disable iff (!rst_n) double_error[0]);
  c_ecc_double_beat1 :
  cover property (@(posedge clk) disable iff (!rst_n) double_error[1]);

endmodule

bind bd_data_array bd_cover_ecc u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .rsp_valid(rsp_valid),
    .rsp_corrected_words(rsp_corrected_words),
    .rsp_uncorrected_words(rsp_uncorrected_words)
);
