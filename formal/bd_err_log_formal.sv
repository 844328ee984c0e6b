module bd_err_log_formal
  import bd_pkg::*;
#(
    parameter  int NUM_ERR_SRC = 3,
    parameter  int LOG_DEPTH = 4,
    parameter  int CNT_W = 3,
    localparam int LEVEL_W = $clog2(LOG_DEPTH + 1),
    localparam int SRC_W = $clog2(NUM_ERR_SRC + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_ERR_SRC-1:0] err_valid,
    input err_rec_t [NUM_ERR_SRC-1:0] err_rec,
    input logic log_enable,
    input logic pop,
    input logic overflow_clear,
    input logic [NUM_ERR_CLASSES-1:0] class_clear,
    input logic [NUM_ERR_CLASSES-1:0] irq_clear,
    input logic [NUM_ERR_CLASSES-1:0] irq_enable,
    input logic follow
);

  localparam logic [CNT_W:0] CNT_MAX = {1'b0, {CNT_W{1'b1}}};

  logic head_valid;
  err_rec_t head;
  logic [LEVEL_W-1:0] level;
  logic [CNT_W-1:0] overflow_count;
  logic [NUM_ERR_CLASSES-1:0][CNT_W-1:0] class_count;

  bd_err_log #(
      .NUM_ERR_SRC(NUM_ERR_SRC),
      .LOG_DEPTH(LOG_DEPTH),
      .CNT_W(CNT_W)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .err_valid(err_valid),
      .err_rec(err_rec),
      .log_enable(log_enable),
      .pop(pop),
      .head_valid(head_valid),
      .head(head),
      .level(level),
      .overflow_count(overflow_count),
      .overflow_clear(overflow_clear),
      .class_count(class_count),
      .class_clear(class_clear),
      .irq_status(),
      .irq_clear(irq_clear),
      .irq_enable(irq_enable),
      .irq()
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_n);

  // expected log traffic: the lowest SOURCE field, then the lowest input, is logged while
  // there is room
  logic any_report;
  err_rec_t first_rec;
  logic taken;
  logic push;
  logic [SRC_W-1:0] reports;
  logic [NUM_ERR_CLASSES-1:0][SRC_W-1:0] class_reports;

  always_comb begin
    any_report = 1'b0;
    first_rec = '0;
    reports = '0;
    class_reports = '0;
    for (int s = 0; s < NUM_ERR_SRC; s++) begin
      if (err_valid[s]) begin
        if (!any_report || err_rec[s].source < first_rec.source) first_rec = err_rec[s];
        any_report = 1'b1;
        reports = reports + 1'b1;
        class_reports[syndrome_class(err_rec[s].syndrome)] += SRC_W'(1);
      end
    end
  end

  assign taken = pop && head_valid;
  assign push = log_enable && any_report && (level != LEVEL_W'(LOG_DEPTH) || taken);

  // one logged record, picked by the solver, is followed to the head
  logic tracking_q;
  err_rec_t value_q;
  logic [LEVEL_W-1:0] ahead_q;
  logic [LEVEL_W-1:0] level_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      value_q <= '0;
      ahead_q <= '0;
      level_q <= '0;
    end else begin
      level_q <= level_q + LEVEL_W'(push) - LEVEL_W'(taken);
      if (!tracking_q) begin
        if (push && follow) begin
          tracking_q <= 1'b1;
          value_q <= first_rec;
          ahead_q <= level - LEVEL_W'(taken);
        end
      end else if (taken) begin
        if (ahead_q == '0) tracking_q <= 1'b0;
        else ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (level == level_q);
      assert (level <= LEVEL_W'(LOG_DEPTH));
      assert (head_valid == (level != '0));
      if (tracking_q) begin
        assert (ahead_q < level);
        if (taken && ahead_q == '0) assert (head == value_q);
      end
    end
  end

  // counters add this cycle's reports and stop at the top
  logic [NUM_ERR_CLASSES-1:0][CNT_W:0] class_expect_q;
  logic [CNT_W:0] overflow_expect_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_ERR_CLASSES; c++) begin
      class_expect_q[c] <= (class_clear[c] ? '0 : {1'b0, class_count[c]}) +
          (CNT_W + 1)'(class_reports[c]);
    end
    overflow_expect_q <= (overflow_clear ? '0 : {1'b0, overflow_count}) +
        (CNT_W + 1)'(log_enable ? reports - SRC_W'(push) : '0);
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n)) begin
      for (int c = 0; c < NUM_ERR_CLASSES; c++) begin
        if (class_expect_q[c] > CNT_MAX) assert (class_count[c] == CNT_MAX[CNT_W-1:0]);
        else assert ({1'b0, class_count[c]} == class_expect_q[c]);
      end
      if (overflow_expect_q > CNT_MAX) assert (overflow_count == CNT_MAX[CNT_W-1:0]);
      else assert ({1'b0, overflow_count} == overflow_expect_q);
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (tracking_q && taken && ahead_q == LEVEL_W'(LOG_DEPTH - 1));
      cover (overflow_count == CNT_MAX[CNT_W-1:0] && class_count[0] == CNT_MAX[CNT_W-1:0]);
    end
  end

endmodule
