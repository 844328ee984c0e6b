module bd_err_log_chk
  import bd_pkg::*;
#(
    parameter int NUM_ERR_SRC = 8,
    parameter int LOG_DEPTH = 16,
    parameter int CNT_W = 16,
    localparam int LEVEL_W = $clog2(LOG_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_ERR_SRC-1:0] err_valid,
    input err_rec_t [NUM_ERR_SRC-1:0] err_rec,
    input logic [NUM_ERR_SRC-1:0] pick,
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

  // one report wins, and none of the cycle has a lower source
  a_pick_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pick
  ) && ((pick != '0) == (err_valid != '0)));

  for (genvar s = 0; s < NUM_ERR_SRC; s++) begin : g_pick
    for (genvar o = 0; o < NUM_ERR_SRC; o++) begin : g_other
      a_pick_lowest :
      assert property (@(posedge clk) disable iff (!rst_n)
          pick[s] && err_valid[o] |-> err_rec[o].source >= err_rec[s].source);
    end
  end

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
