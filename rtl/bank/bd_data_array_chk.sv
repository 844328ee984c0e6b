module bd_data_array_chk
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_write,
    input logic [LINE_INDEX_W-1:0] req_index,
    input logic rsp_valid,
    input logic [WORDS_PER_LINE-1:0] rsp_corrected_words,
    input logic [WORDS_PER_LINE-1:0] rsp_uncorrected_words,
    input logic inject_armed_q,
    input logic inject_now
);

  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !$isunknown(
      req_write
  ) && !$isunknown(
      req_index
  ));

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_write |=> rsp_valid);

  a_no_stray_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_valid && !req_write) |=> !rsp_valid);

  a_word_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> (rsp_corrected_words & rsp_uncorrected_words) == '0);

  a_inject_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_now |-> inject_armed_q && req_valid && req_write);

endmodule
