module bd_err_log_chk
  import bd_pkg::*;
#(
    parameter int LOG_DEPTH = 16,
    parameter int CNT_W = 16,
    localparam int LEVEL_W = $clog2(LOG_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic do_pop,
    input logic full,
    input logic head_valid,
    input logic [LEVEL_W-1:0] level,
    input logic [CNT_W-1:0] overflow_count,
    input logic overflow_clear,
    input logic [NUM_ERR_CLASSES-1:0][CNT_W-1:0] class_count,
    input logic [NUM_ERR_CLASSES-1:0] class_clear,
    input logic [NUM_ERR_CLASSES-1:0] irq_status,
    input logic [NUM_ERR_CLASSES-1:0] irq_enable,
    input logic irq
);

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level) <= LOG_DEPTH);

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) full && !do_pop |-> !push);

  a_pop_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) do_pop |-> head_valid);

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> level == $past(
      level
  ) + LEVEL_W'($past(
      push
  )) - LEVEL_W'($past(
      do_pop
  )));

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  a_overflow_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow_clear |=> overflow_count >= $past(
      overflow_count
  ));

  for (genvar c = 0; c < NUM_ERR_CLASSES; c++) begin : g_class
    a_count_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n)
        !class_clear[c] |=> class_count[c] >= $past(
        class_count[c]
    ));
  end

endmodule
