module bd_fwd_window
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [SEQ_W-1:0] check_seq,
    output syndrome_e check_syn,
    input logic accept,
    input logic [NUM_FWD-1:0] answer_valid,
    input logic [SEQ_W-1:0] answer_seq[NUM_FWD]
);

  localparam int IDX_W = $clog2(FWD_WINDOW);

  logic [SEQ_W-1:0] base_q;
  logic [FWD_WINDOW-1:0] seen_q;
  logic [FWD_WINDOW-1:0] done_q;
  logic [SEQ_W-1:0] offset;
  logic [IDX_W-1:0] check_idx;
  logic [IDX_W-1:0] base_idx;
  logic advance;

  // the window is indexed by the low bits, so a slot is reused 128 numbers later
  assign offset = check_seq - base_q;
  assign check_idx = check_seq[IDX_W-1:0];
  assign base_idx = base_q[IDX_W-1:0];

  always_comb begin
    if (offset >= SEQ_W'(FWD_WINDOW)) check_syn = SYN_SEQ_WINDOW;
    else if (seen_q[check_idx]) check_syn = SYN_SEQ_REPLAY;
    else check_syn = SYN_NONE;
  end

  assign advance = seen_q[base_idx] && done_q[base_idx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q <= '0;
      seen_q <= '0;
      done_q <= '0;
    end else begin
      logic [FWD_WINDOW-1:0] seen;
      logic [FWD_WINDOW-1:0] done;
      seen = seen_q;
      done = done_q;
      for (int f = 0; f < NUM_FWD; f++) begin
        if (answer_valid[f]) done[answer_seq[f][IDX_W-1:0]] = 1'b1;
      end
      if (advance) begin
        seen[base_idx] = 1'b0;
        done[base_idx] = 1'b0;
      end
      if (accept) seen[check_idx] = 1'b1;
      seen_q <= seen;
      done_q <= done;
      if (advance) base_q <= base_q + 1'b1;
    end
  end

endmodule
