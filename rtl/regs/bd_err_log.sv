module bd_err_log
  import bd_pkg::*;
#(
    parameter int NUM_ERR_SRC = 8,
    parameter int LOG_DEPTH = 16,
    parameter int CNT_W = 16,
    localparam int PTR_W = $clog2(LOG_DEPTH),
    localparam int LEVEL_W = $clog2(LOG_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_ERR_SRC-1:0] err_valid,
    input err_rec_t [NUM_ERR_SRC-1:0] err_rec,
    input logic log_enable,
    input logic pop,
    output logic head_valid,
    output err_rec_t head,
    output logic [LEVEL_W-1:0] level,
    output logic [CNT_W-1:0] overflow_count,
    input logic overflow_clear,
    output logic [NUM_ERR_CLASSES-1:0][CNT_W-1:0] class_count,
    input logic [NUM_ERR_CLASSES-1:0] class_clear,
    output logic [NUM_ERR_CLASSES-1:0] irq_status,
    input logic [NUM_ERR_CLASSES-1:0] irq_clear,
    input logic [NUM_ERR_CLASSES-1:0] irq_enable,
    output logic irq
);

  localparam int SRC_W = $clog2(NUM_ERR_SRC + 1);
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  logic [NUM_ERR_CLASSES-1:0][SRC_W-1:0] class_reports;
  logic [NUM_ERR_CLASSES-1:0] class_seen;
  logic [SRC_W-1:0] reports;
  logic [NUM_ERR_SRC-1:0] pick;
  logic pick_valid;
  err_rec_t pick_rec;
  logic full;
  logic push;
  logic do_pop;
  logic [SRC_W-1:0] lost;

  err_rec_t entries_q[LOG_DEPTH];
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;

  // reports by class
  always_comb begin
    class_reports = '0;
    reports = '0;
    for (int s = 0; s < NUM_ERR_SRC; s++) begin
      if (err_valid[s]) begin
        class_reports[syndrome_class(err_rec[s].syndrome)] += SRC_W'(1);
        reports += SRC_W'(1);
      end
    end
    for (int c = 0; c < NUM_ERR_CLASSES; c++) class_seen[c] = (class_reports[c] != '0);
  end

  // The lowest SOURCE field wins the log slot, then the lowest input. The
  // inputs are not in SOURCE order, and one input can carry several sources.
  always_comb begin
    for (int s = 0; s < NUM_ERR_SRC; s++) begin
      pick[s] = err_valid[s];
      for (int o = 0; o < NUM_ERR_SRC; o++) begin
        if (err_valid[o] && ranks_before(err_rec[o].source, o, err_rec[s].source, s))
          pick[s] = 1'b0;
      end
    end
  end

  function automatic logic ranks_before(input err_src_e a_source, input int a_input,
                                        input err_src_e b_source, input int b_input);
    if (a_source != b_source) ranks_before = a_source < b_source;
    else ranks_before = a_input < b_input;
  endfunction

  always_comb begin
    pick_rec = '0;
    for (int s = 0; s < NUM_ERR_SRC; s++) pick_rec |= err_rec[s] & {ERR_REC_W{pick[s]}};
  end

  assign pick_valid = |err_valid;

  assign full = (level == LEVEL_W'(LOG_DEPTH));
  assign do_pop = pop && head_valid;
  assign push = log_enable && pick_valid && (!full || do_pop);
  assign lost = log_enable ? reports - SRC_W'(push) : '0;

  // log fifo
  always_ff @(posedge clk) begin
    if (push) entries_q[tail_q] <= pick_rec;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      level  <= '0;
    end else begin
      if (push) tail_q <= tail_q + PTR_W'(1);
      if (do_pop) head_q <= head_q + PTR_W'(1);
      level <= level + LEVEL_W'(push) - LEVEL_W'(do_pop);
    end
  end

  assign head_valid = (level != '0);
  assign head = entries_q[head_q];

  // saturating counters, a clear restarts from this cycle's reports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_count <= '0;
      overflow_count <= '0;
    end else begin
      for (int c = 0; c < NUM_ERR_CLASSES; c++) begin
        class_count[c] <= saturate(class_clear[c] ? '0 : class_count[c], class_reports[c]);
      end
      overflow_count <= saturate(overflow_clear ? '0 : overflow_count, lost);
    end
  end

  function automatic logic [CNT_W-1:0] saturate(input logic [CNT_W-1:0] count,
                                                input logic [SRC_W-1:0] add);
    logic [CNT_W:0] sum;
    sum = {1'b0, count} + (CNT_W + 1)'(add);
    saturate = sum[CNT_W] ? CNT_MAX : sum[CNT_W-1:0];
  endfunction

  // interrupt, a new report wins over a clear
  always_ff @(posedge clk) begin
    if (!rst_n) irq_status <= '0;
    else irq_status <= (irq_status & ~irq_clear) | class_seen;
  end

  assign irq = |(irq_status & irq_enable);

endmodule
