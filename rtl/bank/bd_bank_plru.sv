module bd_bank_plru
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input set_t rd_set,
    input logic [NUM_WAYS-1:0] busy,
    input logic [NUM_WAYS-1:0] invalid,
    input logic [NUM_WAYS-1:0] no_l1,
    output logic victim_found,
    output way_t victim_way,
    input logic touch_valid,
    input set_t touch_set,
    input way_t touch_way
);

  localparam int LEVELS = WAY_W;

  logic [NUM_SETS-1:0][PLRU_W-1:0] bits_q;
  logic [PLRU_W-1:0] rd_bits;
  logic [NUM_WAYS-1:0] free;
  logic [NUM_WAYS-1:0] candidates;
  logic [PLRU_W-1:0] touched;

  // victim classes
  assign free = ~busy;

  always_comb begin
    if ((free & invalid) != '0) candidates = free & invalid;
    else if ((free & no_l1) != '0) candidates = free & no_l1;
    else candidates = free;
  end

  assign victim_found = candidates != '0;
  assign rd_bits = bits_q[rd_set];

  // Walk the tree from the root. Each node bit points at the older half, and
  // the walk turns the other way when that half holds no candidate.
  always_comb begin
    int node;
    int span;
    int base;
    logic [NUM_WAYS-1:0] left;
    logic [NUM_WAYS-1:0] right;
    logic go_right;

    node = 0;
    base = 0;
    span = NUM_WAYS;
    victim_way = '0;
    for (int level = 0; level < LEVELS; level++) begin
      span  = span / 2;
      left  = '0;
      right = '0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (w >= base && w < base + span) left[w] = candidates[w];
        if (w >= base + span && w < base + 2 * span) right[w] = candidates[w];
      end
      if (rd_bits[node]) go_right = right != '0;
      else go_right = left == '0;
      victim_way[LEVELS-1-level] = go_right;
      if (go_right) base = base + span;
      node = 2 * node + 1 + int'(go_right);
    end
  end

  // point every node on the path away from the touched way
  always_comb begin
    int node;

    touched = bits_q[touch_set];
    node = 0;
    for (int level = 0; level < LEVELS; level++) begin
      touched[node] = !touch_way[LEVELS-1-level];
      node = 2 * node + 1 + int'(touch_way[LEVELS-1-level]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bits_q <= '0;
    end else if (touch_valid) begin
      bits_q[touch_set] <= touched;
    end
  end

endmodule
