module bd_err_log_sva
  import bd_pkg::*;
#(
    parameter  int NUM_ERR_SRC = 8,
    parameter  int LOG_DEPTH = 16,
    parameter  int CNT_W = 16,
    localparam int LEVEL_W = $clog2(LOG_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic log_enable,
    input logic pick_valid,
    input err_rec_t pick_rec,
    input logic push,
    input logic do_pop,
    input logic head_valid,
    input err_rec_t head,
    input logic [LEVEL_W-1:0] level,
    input logic [CNT_W-1:0] overflow_count,
    input logic overflow_clear,
    input logic [NUM_ERR_CLASSES-1:0][CNT_W-1:0] class_count,
    input logic [NUM_ERR_CLASSES-1:0] class_clear
);

  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  err_rec_t model[$];

  // reference log
  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) model.delete();
    else begin
      if (do_pop && model.size() != 0) void'(model.pop_front());
      if (push) model.push_back(pick_rec);
    end
  end

  a_log_level :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) level == LEVEL_W'(model.size()));
  a_log_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      do_pop |-> model.size() != 0 && head == model[0]);
  a_log_room :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (log_enable && pick_valid && level != LEVEL_W'(LOG_DEPTH)) |-> push);

  // counters never wrap: without a clear they only grow, and stay at the top
  for (genvar c = 0; c < NUM_ERR_CLASSES; c++) begin : g_class
    a_class_grows :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        !class_clear[c] |=> class_count[c] >= $past(class_count[c]));
    a_class_stays :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        (!class_clear[c] && class_count[c] == CNT_MAX) |=> class_count[c] == CNT_MAX);
  end

  a_overflow_grows :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !overflow_clear |=> overflow_count >= $past(overflow_count));
  a_overflow_stays :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (!overflow_clear && overflow_count == CNT_MAX) |=> overflow_count == CNT_MAX);

endmodule

bind bd_err_log bd_err_log_sva #(
    .NUM_ERR_SRC(NUM_ERR_SRC),
    .LOG_DEPTH(LOG_DEPTH),
    .CNT_W(CNT_W)
) u_err_log_sva (.*);
