module bd_core_srsp_chk
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic push,
    input srsp_line_t message,
    input srsp_line_t head,
    input logic trk_valid,
    input logic trk_ready,
    input logic fwd_valid,
    input logic fwd_ready,
    input logic wb_taken
);

  srsp_line_t expected_q[$];
  srsp_line_t front;
  logic front_valid;
  logic deliver;

  // the oldest message not yet handed on, or the one arriving into an empty queue
  always_comb begin
    front_valid = (expected_q.size() > 0) || push;
    front = (expected_q.size() > 0) ? expected_q[0] : message;
  end

  assign deliver = (trk_valid && trk_ready) || (fwd_valid && fwd_ready) || wb_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_q.delete();
    end else begin
      if (push) expected_q.push_back(message);
      if (deliver && front_valid) void'(expected_q.pop_front());
    end
  end

  // every message leaves once, in arrival order, and nothing leaves that did not arrive
  a_srsp_order :
  assert property (@(posedge clk) disable iff (!rst_n) deliver |-> front_valid && head == front)
  else $error("SRSP of core %0d left as %p, expected %p", head.core, head, front);
  a_srsp_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {trk_valid && trk_ready, fwd_valid && fwd_ready, wb_taken}
  ));

endmodule

bind bd_core_srsp bd_core_srsp_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .message(message),
    .head(head),
    .trk_valid(trk_valid),
    .trk_ready(trk_ready),
    .fwd_valid(fwd_valid),
    .fwd_ready(fwd_ready),
    .wb_taken(wb_taken)
);
