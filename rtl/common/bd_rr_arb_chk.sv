module bd_rr_arb_chk #(
    parameter int N = 4,
    parameter bit HOLD = 1'b0,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic advance,
    input logic [N-1:0] gnt,
    input logic [IDX_W-1:0] gnt_idx,
    input logic gnt_valid
);

  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt));
  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0);
  a_gnt_when_req :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> gnt_valid && gnt[gnt_idx]);
  a_no_gnt_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (req == '0) |-> !gnt_valid);

  // a requester that stays waiting is not passed over twice in a row
  logic last_used_q;
  logic [IDX_W-1:0] last_idx_q;
  logic contended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_used_q <= 1'b0;
      last_idx_q  <= '0;
    end else begin
      last_used_q <= advance && gnt_valid;
      last_idx_q  <= gnt_idx;
    end
  end

  assign contended = $countones(req) > 1;

  a_rotate :
  assert property (@(posedge clk) disable iff (!rst_n)
      (last_used_q && contended) |-> gnt_idx != last_idx_q);

  // an unused grant is kept while its requester waits
  if (HOLD) begin : g_hold
    logic last_held_q;

    always_ff @(posedge clk) begin
      if (!rst_n) last_held_q <= 1'b0;
      else last_held_q <= gnt_valid && !advance;
    end

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (last_held_q && req[last_idx_q]) |-> gnt_idx == last_idx_q);
  end

endmodule

bind bd_rr_arb bd_rr_arb_chk #(
    .N(N),
    .HOLD(HOLD)
) u_rr_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .advance(advance),
    .gnt(gnt),
    .gnt_idx(gnt_idx),
    .gnt_valid(gnt_valid)
);
