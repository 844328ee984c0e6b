module bd_fwd_window_formal
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [SEQ_W-1:0] check_seq,
    input logic accept,
    input logic [NUM_FWD-1:0] answer_valid,
    input logic [SEQ_W-1:0] answer_seq[NUM_FWD],
    input logic [SEQ_W-1:0] watch_seq
);

  localparam int IDX_W = $clog2(FWD_WINDOW);

  syndrome_e check_syn;

  bd_fwd_window u_window (
      .clk(clk),
      .rst_n(rst_n),
      .check_seq(check_seq),
      .check_syn(check_syn),
      .accept(accept),
      .answer_valid(answer_valid),
      .answer_seq(answer_seq)
  );

  logic [SEQ_W-1:0] base;
  logic [SEQ_W-1:0] watch_offset;
  logic [IDX_W-1:0] watch_idx;

  assign base = u_window.base_q;
  assign watch_offset = watch_seq - base;
  assign watch_idx = watch_seq[IDX_W-1:0];

  logic started_q = 1'b0;
  logic [SEQ_W-1:0] watch_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    watch_q <= watch_seq;
  end

  // the forward handler takes only what the window passes, and answers each taken forward
  // once: answers name a number inside the window that was taken and is not yet answered
  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) assume (watch_seq == watch_q);
    if (accept) assume (check_syn == SYN_NONE);
    for (int f = 0; f < NUM_FWD; f++) begin
      if (answer_valid[f]) begin
        assume (SEQ_W'(answer_seq[f] - base) < SEQ_W'(FWD_WINDOW));
        assume (u_window.seen_q[answer_seq[f][IDX_W-1:0]]);
        assume (!u_window.done_q[answer_seq[f][IDX_W-1:0]]);
      end
    end
  end

  // the watched number: taken and not yet passed by the window, taken and not yet answered
  logic taken_q;
  logic open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
      open_q  <= 1'b0;
    end else begin
      if (accept && check_seq == watch_seq) begin
        taken_q <= 1'b1;
        open_q  <= 1'b1;
      end else begin
        if (u_window.advance && base == watch_seq) taken_q <= 1'b0;
        for (int f = 0; f < NUM_FWD; f++) begin
          if (answer_valid[f] && answer_seq[f] == watch_seq) open_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // nothing outside the window is accepted
      if (check_syn == SYN_NONE) assert (SEQ_W'(check_seq - base) < SEQ_W'(FWD_WINDOW));

      // a number is accepted at most once while it is inside the window
      if (taken_q && check_seq == watch_seq) assert (check_syn != SYN_NONE);
      if (taken_q) assert (watch_offset < SEQ_W'(FWD_WINDOW) && u_window.seen_q[watch_idx]);

      // the window never moves past a number that is still unanswered
      assert ((u_window.done_q & ~u_window.seen_q) == '0);
      if (open_q) assert (taken_q && !u_window.done_q[watch_idx]);
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (taken_q && !open_q && check_seq == watch_seq && check_syn == SYN_SEQ_REPLAY);
      cover (!taken_q && $past(taken_q) && watch_seq == 16'd2);
    end
  end

endmodule
