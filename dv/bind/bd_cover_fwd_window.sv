// cover point of the forward sequence window
module bd_cover_fwd_window
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [SEQ_W-1:0] check_seq,
    input syndrome_e check_syn,
    input logic accept,
    input logic [NUM_FWD-1:0] answer_valid,
    input logic [SEQ_W-1:0] answer_seq[NUM_FWD]
);

  // oldest number not yet both received and answered, kept from the ports alone
  logic [SEQ_W-1:0] oldest;
  bit received[logic [SEQ_W-1:0]];
  bit answered[logic [SEQ_W-1:0]];
  logic far_edge;

  always @(posedge clk) begin
    far_edge <= accept && check_syn == SYN_NONE && SEQ_W'(check_seq - oldest) == SEQ_W'(FWD_WINDOW - 1);
    if (!rst_n) begin
      oldest = '0;
      received.delete();
      answered.delete();
    end else begin
      if (accept && check_syn == SYN_NONE) received[check_seq] = 1;
      for (int f = 0; f < NUM_FWD; f++) if (answer_valid[f]) answered[answer_seq[f]] = 1;
      while (received.exists(
          oldest
      ) && answered.exists(
          oldest
      )) begin
        received.delete(oldest);
        answered.delete(oldest);
        oldest++;
      end
    end
  end

  c_fwd_window_far_edge :
  cover property (@(posedge clk) disable iff (!rst_n) far_edge);

endmodule

bind bd_fwd_window bd_cover_fwd_window u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .check_seq(check_seq),
    .check_syn(check_syn),
    .accept(accept),
    .answer_valid(answer_valid),
    .answer_seq(answer_seq)
);
