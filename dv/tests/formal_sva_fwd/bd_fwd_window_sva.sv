module bd_fwd_window_sva
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [SEQ_W-1:0] check_seq,
    input syndrome_e check_syn,
    input logic accept,
    input logic [NUM_FWD-1:0] answer_valid,
    input logic [SEQ_W-1:0] answer_seq[NUM_FWD],
    input logic [SEQ_W-1:0] base_q,
    input logic advance
);

  // numbers taken and not yet passed by the window, and taken and not yet answered
  logic [2**SEQ_W-1:0] taken;
  logic [2**SEQ_W-1:0] open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
      open  <= '0;
    end else begin
      for (int f = 0; f < NUM_FWD; f++) begin
        if (answer_valid[f]) open[answer_seq[f]] <= 1'b0;
      end
      if (advance) taken[base_q] <= 1'b0;
      if (accept) begin
        taken[check_seq] <= 1'b1;
        open[check_seq]  <= 1'b1;
      end
    end
  end

  // the port holds no forward until the first one arrives
  a_window_inside :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (!$isunknown(check_seq) && check_syn == SYN_NONE) |-> SEQ_W'(check_seq - base_q) < SEQ_W'(FWD_WINDOW));
  a_window_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (!$isunknown(check_seq) && taken[check_seq]) |-> check_syn != SYN_NONE);
  a_window_accept_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) accept |-> !taken[check_seq]);
  a_window_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) advance |-> !open[base_q]);

endmodule

bind bd_fwd_window bd_fwd_window_sva u_fwd_window_sva (.*);
