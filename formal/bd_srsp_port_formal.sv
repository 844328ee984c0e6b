module bd_srsp_port_formal
  import bd_pkg::*;
#(
    parameter  int DEPTH   = 2,
    localparam int COUNT_W = $clog2(DEPTH + 2)
) (
    input logic clk,
    input logic rst_n,
    input logic open,
    input logic in_valid,
    input core_srsp_op_e in_op,
    input txn_id_t in_id,
    input snp_tag_t in_tag,
    input line_addr_t in_addr,
    input logic in_beat,
    input beat_t in_data,
    input logic in_poison,
    input logic trk_ready,
    input logic fwd_ready,
    input logic wb_taken,
    input logic [NUM_BANKS-1:0] evt_valid,
    input bank_evt_t [NUM_BANKS-1:0] evt_data,
    input logic err_taken,
    input logic follow
);

  logic in_ready;
  srsp_line_t head;
  logic trk_valid;
  logic fwd_valid;
  logic wb_valid;
  logic wb_wait;
  logic err_valid;
  err_rec_t err_rec;

  bd_core_srsp #(
      .CORE (1),
      .DEPTH(DEPTH)
  ) u_srsp (
      .clk(clk),
      .rst_n(rst_n),
      .open(open),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_op(in_op),
      .in_id(in_id),
      .in_tag(in_tag),
      .in_addr(in_addr),
      .in_beat(in_beat),
      .in_data(in_data),
      .in_poison(in_poison),
      .head(head),
      .trk_valid(trk_valid),
      .trk_ready(trk_ready),
      .fwd_valid(fwd_valid),
      .fwd_ready(fwd_ready),
      .wb_valid(wb_valid),
      .wb_taken(wb_taken),
      .wb_wait(wb_wait),
      .evt_valid(evt_valid),
      .evt_data(evt_data),
      .err_valid(err_valid),
      .err_rec(err_rec),
      .err_taken(err_taken)
  );

  logic push;
  srsp_line_t message;
  logic deliver;

  assign push = u_srsp.push;
  assign message = u_srsp.message;
  assign deliver = (trk_valid && trk_ready) || (fwd_valid && fwd_ready) || wb_taken;

  // start in reset; the write-back arbiter takes only an offered write-back, the error
  // log only a pending record
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (wb_taken) assume (wb_valid);
    if (err_taken) assume (err_valid);
  end

  // The line data is carried by the queue, whose proof covers it, and is left out here.
  function automatic srsp_line_t control(input srsp_line_t line);
    control = line;
    control.data = '0;
  endfunction

  // one assembled message, picked by the solver, is followed to the point it leaves
  logic [COUNT_W-1:0] outstanding_q;
  logic tracking_q;
  srsp_line_t value_q;
  logic [COUNT_W-1:0] ahead_q;
  logic start;
  logic passes;

  assign start  = !tracking_q && push && follow;
  assign passes = start && deliver && (outstanding_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      tracking_q <= 1'b0;
      value_q <= '0;
      ahead_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + COUNT_W'(push) - COUNT_W'(deliver);
      if (start && !passes) begin
        tracking_q <= 1'b1;
        value_q <= control(message);
        ahead_q <= outstanding_q - COUNT_W'(deliver);
      end else if (tracking_q && deliver) begin
        if (ahead_q == '0) tracking_q <= 1'b0;
        else ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // nothing leaves that did not arrive, and the queue never holds more than its depth
      if (deliver) assert (outstanding_q != '0 || push);
      assert (outstanding_q <= COUNT_W'(DEPTH));
      assert (outstanding_q == COUNT_W'(u_srsp.u_queue.count_q));
      assert (!(trk_valid && fwd_valid) && !(trk_valid && wb_valid) && !(fwd_valid && wb_valid));

      // the followed message leaves intact after exactly the messages ahead of it
      if (passes) assert (head == message);
      if (tracking_q) assert (ahead_q < outstanding_q);
      if (tracking_q && deliver && ahead_q == '0) assert (control(head) == value_q);

      // nothing passes a write-back that the bank has not finished
      if (wb_wait) assert (!trk_valid && !fwd_valid && !wb_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (tracking_q && deliver && ahead_q == COUNT_W'(DEPTH - 1) && head.op == SRSP_SNPACKDATA);
      cover (passes && head.op == SRSP_GRANTACK);
      cover ($past(wb_wait) && !wb_wait && tracking_q && deliver && ahead_q == '0);
    end
  end

endmodule
