module bd_rsp_buffer #(
    parameter  int NUM_CORES   = 8,
    parameter  int CORE_W      = 3,
    parameter  int NUM_BANKS   = 4,
    parameter  int LINES       = 4,
    parameter  int LINE_W      = 8,
    localparam int NUM_WRITERS = NUM_BANKS + 1,
    localparam int SLOT_W      = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,

    output logic [NUM_CORES-1:0] rsp_full,
    input logic [NUM_WRITERS-1:0] rsv_valid,
    input logic [NUM_WRITERS-1:0][CORE_W-1:0] rsv_core,
    output logic [NUM_WRITERS-1:0] grant,
    output logic [NUM_WRITERS-1:0][SLOT_W-1:0] grant_slot,
    input logic [NUM_WRITERS-1:0] wr_valid,
    input logic [NUM_WRITERS-1:0][CORE_W-1:0] wr_core,
    input logic [NUM_WRITERS-1:0][SLOT_W-1:0] wr_slot,
    input logic [NUM_WRITERS-1:0][LINE_W-1:0] wr_line,
    input logic direct_two_beat,
    input logic [NUM_WRITERS-1:0] cancel_valid,
    input logic [NUM_WRITERS-1:0][CORE_W-1:0] cancel_core,
    input logic [NUM_WRITERS-1:0][SLOT_W-1:0] cancel_slot,

    output logic [NUM_CORES-1:0] out_valid,
    output logic [NUM_CORES-1:0][LINE_W-1:0] out_line,
    output logic [NUM_CORES-1:0][SLOT_W-1:0] out_slot,
    input logic [NUM_CORES-1:0] out_pop
);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [CORE_W-1:0] core_t;
  typedef logic [$clog2(NUM_BANKS)-1:0] bank_t;

  localparam int DIRECT = NUM_BANKS;
  localparam int RANK_W = $clog2(NUM_BANKS);

  typedef enum logic [1:0] {
    SLOT_FREE = 2'd0,
    SLOT_RESERVED = 2'd1,
    SLOT_WRITTEN = 2'd2
  } slot_state_e;

  slot_state_e [NUM_CORES-1:0][LINES-1:0] slot_state_q;
  logic [NUM_CORES-1:0][LINES-1:0][LINE_W-1:0] slot_line_q;
  // older_q[c][i][j]: slot i was written before slot j
  logic [NUM_CORES-1:0][LINES-1:0][LINES-1:0] older_q;
  logic [NUM_CORES-1:0][LINES-1:0] slot_free;
  logic [NUM_CORES-1:0][LINES-1:0] slot_written;
  logic [NUM_CORES-1:0][LINES-1:0] slot_leave;

  logic [NUM_WRITERS-1:0] rsv_grant;
  slot_t [NUM_WRITERS-1:0] rsv_slot;
  logic [NUM_CORES-1:0][LINES-1:0] free_after_direct;
  bank_t [NUM_CORES-1:0] turn_q;
  logic [NUM_BANKS-1:0][RANK_W-1:0] rank;
  logic [NUM_BANKS-1:0] grant_q;
  slot_t [NUM_BANKS-1:0] slot_q;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_full
    assign rsp_full[c] = slot_free[c] == '0;
  end

  // The last writer (the RAC) is served in the cycle it asks, from the slot
  // states at the start of the cycle. Banks asking for one core are then
  // ranked from that core's turn pointer, and the bank of rank r gets the
  // core's r-th slot left. The bank grants are registered, so no bank's issue
  // waits on another bank in the same cycle.
  always_comb begin
    rsv_grant = '0;
    rsv_slot  = '0;
    for (int s = LINES - 1; s >= 0; s--) begin
      if (slot_free[rsv_core[DIRECT]][s]) begin
        rsv_grant[DIRECT] = rsv_valid[DIRECT];
        rsv_slot[DIRECT]  = slot_t'(s);
      end
    end
    free_after_direct = slot_free;
    if (rsv_grant[DIRECT]) free_after_direct[rsv_core[DIRECT]][rsv_slot[DIRECT]] = 1'b0;

    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_t own_distance;
      bank_t distance;
      int count;
      own_distance = bank_t'(b) - turn_q[rsv_core[b]];
      rank[b] = '0;
      for (int other = 0; other < NUM_BANKS; other++) begin
        distance = bank_t'(other) - turn_q[rsv_core[b]];
        if (other != b && rsv_valid[other] && rsv_core[other] == rsv_core[b] &&
            distance < own_distance)
          rank[b] = rank[b] + 1'b1;
      end
      count = 0;
      for (int s = 0; s < LINES; s++) begin
        if (free_after_direct[rsv_core[b]][s]) begin
          if (count == int'(rank[b]) && !rsv_grant[b]) begin
            rsv_grant[b] = rsv_valid[b];
            rsv_slot[b]  = slot_t'(s);
          end
          count++;
        end
      end
    end
  end

  // the turn moves past the last bank served for the core
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic last;
        last = rsv_grant[b];
        for (int other = 0; other < NUM_BANKS; other++) begin
          if (rsv_grant[other] && rsv_core[other] == rsv_core[b] && rank[other] > rank[b])
            last = 1'b0;
        end
        if (last) turn_q[rsv_core[b]] <= bank_t'(b) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else begin
      grant_q <= rsv_grant[NUM_BANKS-1:0];
    end
  end

  always_ff @(posedge clk) begin
    slot_q <= rsv_slot[NUM_BANKS-1:0];
  end

  assign grant = {rsv_grant[DIRECT], grant_q};
  assign grant_slot = {rsv_slot[DIRECT], slot_q};

  logic [NUM_CORES-1:0] waiting;
  logic [NUM_CORES-1:0] direct;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic [LINES-1:0] head_ok;
    slot_t head;
    logic [LINE_W-1:0] head_line;
    logic [LINES-1:0][LINES-1:0] older_d;

    for (genvar s = 0; s < LINES; s++) begin : g_slot
      logic [NUM_WRITERS-1:0] rsv_hit;
      logic [NUM_WRITERS-1:0] wr_hit;
      logic [NUM_WRITERS-1:0] cancel_hit;
      logic [LINE_W-1:0] wr_data;

      assign slot_free[c][s] = slot_state_q[c][s] == SLOT_FREE;
      assign slot_written[c][s] = slot_state_q[c][s] == SLOT_WRITTEN;

      for (genvar w = 0; w < NUM_WRITERS; w++) begin : g_hit
        assign rsv_hit[w] = rsv_grant[w] && (rsv_core[w] == core_t'(c)) &&
            (rsv_slot[w] == slot_t'(s));
        assign wr_hit[w] = wr_valid[w] && (wr_core[w] == core_t'(c)) && (wr_slot[w] == slot_t'(s));
        assign cancel_hit[w] = cancel_valid[w] && (cancel_core[w] == core_t'(c)) &&
            (cancel_slot[w] == slot_t'(s));
      end

      always_comb begin
        wr_data = wr_line[0];
        for (int w = NUM_WRITERS - 1; w >= 0; w--) begin
          if (wr_hit[w]) wr_data = wr_line[w];
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          slot_state_q[c][s] <= SLOT_FREE;
        end else if (|wr_hit) begin
          // the RAC may write a slot in the cycle it is granted
          slot_state_q[c][s] <= SLOT_WRITTEN;
        end else if (|rsv_hit) begin
          slot_state_q[c][s] <= SLOT_RESERVED;
        end else if ((|cancel_hit) || slot_leave[c][s]) begin
          slot_state_q[c][s] <= SLOT_FREE;
        end
      end

      always_ff @(posedge clk) begin
        if (|wr_hit) slot_line_q[c][s] <= wr_data;
      end
    end

    // age order, writes of one cycle ranked the RAC first, then the banks in order
    always_comb begin
      logic [LINES-1:0] so_far;
      int w;
      so_far  = slot_written[c] & ~slot_leave[c];
      older_d = older_q[c];
      for (int k = 0; k < NUM_WRITERS; k++) begin
        w = (k == 0) ? DIRECT : k - 1;
        if (wr_valid[w] && (wr_core[w] == core_t'(c))) begin
          for (int i = 0; i < LINES; i++) begin
            older_d[i][wr_slot[w]] = so_far[i];
            older_d[wr_slot[w]][i] = 1'b0;
          end
          so_far[wr_slot[w]] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) older_q[c] <= '0;
      else older_q[c] <= older_d;
    end

    // oldest written line leaves first
    always_comb begin
      head = '0;
      for (int s = 0; s < LINES; s++) begin
        head_ok[s] = slot_written[c][s];
        for (int i = 0; i < LINES; i++) begin
          if (slot_written[c][i] && older_q[c][i][s]) head_ok[s] = 1'b0;
        end
      end
      for (int s = LINES - 1; s >= 0; s--) begin
        if (head_ok[s]) head = slot_t'(s);
      end
    end

    // A data line the RAC writes while nothing written waits has its first beat
    // on the port in the write cycle. The slot is written anyway and holds the
    // line for the second beat, or for the first if it is not taken.
    assign waiting[c] = |slot_written[c];
    assign direct[c] = !waiting[c] && wr_valid[DIRECT] && (wr_core[DIRECT] == core_t'(c)) &&
        direct_two_beat;

    // selected by compare, as slot numbers past the last line name no slot
    always_comb begin
      head_line = '0;
      for (int s = 0; s < LINES; s++) begin
        if (head == slot_t'(s)) head_line = slot_line_q[c][s];
      end
    end

    assign out_valid[c] = waiting[c] || direct[c];
    assign out_line[c] = waiting[c] ? head_line : wr_line[DIRECT];
    assign out_slot[c] = waiting[c] ? head : wr_slot[DIRECT];

    for (genvar s = 0; s < LINES; s++) begin : g_leave
      assign slot_leave[c][s] = out_pop[c] && (head == slot_t'(s));
    end
  end

endmodule
