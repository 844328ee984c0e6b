module bd_trk_order_formal
  import bd_pkg::*;
#(
    parameter  int SLOTS = 4,
    parameter  int BANKS = 2,
    localparam int IDX_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,
    input logic [SLOTS-1:0] insert_in[BANKS],
    input logic [SLOTS-1:0] waiting,
    input logic [IDX_W-1:0] first,
    input logic [IDX_W-1:0] second
);

  logic [SLOTS-1:0] older[SLOTS];
  logic [SLOTS-1:0] oldest;
  logic [SLOTS-1:0] inserted;

  bd_trk_age #(
      .SLOTS(SLOTS),
      .BANKS(BANKS)
  ) u_age (
      .clk(clk),
      .rst_n(rst_n),
      .insert(insert_in),
      .older(older)
  );

  bd_trk_oldest #(
      .N(SLOTS),
      .SLOTS(SLOTS)
  ) u_oldest (
      .waiting(waiting),
      .older  (older),
      .oldest (oldest)
  );

  logic started_q = 1'b0;
  logic [IDX_W-1:0] first_q;
  logic [IDX_W-1:0] second_q;
  logic [SLOTS-1:0] live_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    first_q   <= first;
    second_q  <= second;
  end

  always_comb begin
    inserted = '0;
    for (int b = 0; b < BANKS; b++) inserted = inserted | insert_in[b];
  end

  // A bank inserts at most one slot a cycle and two banks never insert the same slot.
  // Only slots that have been inserted wait. The followed pair is fixed after reset.
  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) assume (first == first_q && second == second_q);
    assume (first != second);
    for (int b = 0; b < BANKS; b++) begin
      assume ((insert_in[b] & (insert_in[b] - 1'b1)) == '0);
      for (int c = b + 1; c < BANKS; c++) assume ((insert_in[b] & insert_in[c]) == '0);
    end
    assume ((waiting & ~live_q) == '0);
  end

  // reference: whether the first of the pair was inserted before the second
  logic first_before_q;
  logic [BANKS-1:0] first_bank;
  logic [BANKS-1:0] second_bank;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      first_bank[b]  = insert_in[b][first];
      second_bank[b] = insert_in[b][second];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
      first_before_q <= 1'b0;
    end else begin
      live_q <= live_q | inserted;
      if (inserted[first] && inserted[second]) first_before_q <= first_bank < second_bank;
      else if (inserted[first]) first_before_q <= 1'b0;
      else if (inserted[second]) first_before_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // the matrix orders the pair as they were inserted
      if (live_q[first] && live_q[second]) begin
        assert (older[first][second] == first_before_q);
        assert (older[second][first] == !first_before_q);
      end
      assert (!older[first][first]);

      // exactly one waiter is picked, and never one inserted after another waiter
      assert ((oldest & ~waiting) == '0);
      assert ((oldest & (oldest - 1'b1)) == '0);
      assert ((waiting == '0) == (oldest == '0));
      if (waiting[first] && waiting[second] && first_before_q) assert (!oldest[second]);
    end
  end

  // the later of two waiters inserted by two banks in one cycle, and a reinserted slot
  logic same_cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) same_cycle_q <= 1'b0;
    else if (inserted[first] && inserted[second]) same_cycle_q <= 1'b1;
    else if (inserted[first] || inserted[second]) same_cycle_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (same_cycle_q && waiting[first] && waiting[second] && oldest[first] && $countones(
          waiting
      ) == SLOTS);
      cover (live_q[first] && live_q[second] && waiting[first] && waiting[second] &&
             oldest[second] && $past(
          inserted[first]
      ) && $past(
          live_q[first]
      ));
    end
  end

endmodule
