module bd_core_egress
  import bd_pkg::*;
#(
    parameter int SNP_QUEUE_DEPTH = 4,
    localparam int NUM_WRITERS = NUM_BANKS + 1
) (
    input logic clk,
    input logic rst_n,

    bd_rsp_if.egress rsp_wr[NUM_WRITERS],
    bd_snp_if.dst snp_trk[NUM_CORES],
    bd_snp_if.dst snp_fwd[NUM_CORES],

    output logic [NUM_CORES-1:0] core_rsp_valid,
    input logic [NUM_CORES-1:0] core_rsp_ready,
    output logic [NUM_CORES-1:0][2:0] core_rsp_op,
    output logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_rsp_id,
    output logic [NUM_CORES-1:0][PA_W-1:0] core_rsp_addr,
    output logic [NUM_CORES-1:0] core_rsp_beat,
    output logic [NUM_CORES-1:0][BEAT_W-1:0] core_rsp_data,
    output logic [NUM_CORES-1:0] core_rsp_poison,

    output logic [NUM_CORES-1:0] core_snp_valid,
    input logic [NUM_CORES-1:0] core_snp_ready,
    output logic [NUM_CORES-1:0] core_snp_op,
    output logic [NUM_CORES-1:0][PA_W-1:0] core_snp_addr,
    output logic [NUM_CORES-1:0][SNP_TAG_W-1:0] core_snp_tag
);

  typedef logic [RSP_SLOT_W-1:0] slot_t;

  typedef enum logic [1:0] {
    SLOT_FREE = 2'd0,
    SLOT_RESERVED = 2'd1,
    SLOT_WRITTEN = 2'd2
  } slot_state_e;

  typedef struct packed {
    core_snp_op_e op;
    line_addr_t addr;
    snp_tag_t tag;
  } snp_entry_t;

  localparam int SNP_W = $bits(snp_entry_t);

  // flat views of the writer ports
  logic [NUM_WRITERS-1:0] rsv_valid;
  core_t [NUM_WRITERS-1:0] rsv_core;
  // a writer's grant depends only on the grants of lower-numbered writers
  // verilator lint_off UNOPTFLAT
  logic [NUM_WRITERS-1:0] rsv_grant;
  // verilator lint_on UNOPTFLAT
  slot_t [NUM_WRITERS-1:0] rsv_slot;
  logic [NUM_WRITERS-1:0] wr_valid;
  core_t [NUM_WRITERS-1:0] wr_core;
  slot_t [NUM_WRITERS-1:0] wr_slot;
  rsp_line_t [NUM_WRITERS-1:0] wr_line;
  logic [NUM_WRITERS-1:0] cancel_valid;
  core_t [NUM_WRITERS-1:0] cancel_core;
  slot_t [NUM_WRITERS-1:0] cancel_slot;

  for (genvar w = 0; w < NUM_WRITERS; w++) begin : g_writer_if
    assign rsv_valid[w] = rsp_wr[w].rsv_valid;
    assign rsv_core[w] = rsp_wr[w].rsv_core;
    assign rsp_wr[w].rsv_grant = rsv_grant[w];
    assign rsp_wr[w].rsv_slot = rsv_slot[w];
    assign wr_valid[w] = rsp_wr[w].wr_valid;
    assign wr_core[w] = rsp_wr[w].wr_core;
    assign wr_slot[w] = rsp_wr[w].wr_slot;
    assign wr_line[w] = rsp_wr[w].wr_line;
    assign cancel_valid[w] = rsp_wr[w].cancel_valid;
    assign cancel_core[w] = rsp_wr[w].cancel_core;
    assign cancel_slot[w] = rsp_wr[w].cancel_slot;
  end

  slot_state_e [NUM_CORES-1:0][RSP_LINES-1:0] slot_state_q;
  rsp_line_t [NUM_CORES-1:0][RSP_LINES-1:0] slot_line_q;
  // older_q[c][i][j]: slot i was written before slot j
  logic [NUM_CORES-1:0][RSP_LINES-1:0][RSP_LINES-1:0] older_q;
  logic [NUM_CORES-1:0] beat_q;
  logic [NUM_CORES-1:0][RSP_LINES-1:0] slot_free;
  logic [NUM_CORES-1:0][RSP_LINES-1:0] slot_written;
  logic [NUM_CORES-1:0][RSP_LINES-1:0] slot_leave;

  // reservations, lower-numbered writers first
  always_comb begin
    logic [NUM_CORES-1:0][RSP_LINES-1:0] free_left;
    logic found;
    free_left = slot_free;
    for (int w = 0; w < NUM_WRITERS; w++) begin
      rsv_grant[w] = 1'b0;
      rsv_slot[w] = '0;
      found = 1'b0;
      for (int s = RSP_LINES - 1; s >= 0; s--) begin
        if (free_left[rsv_core[w]][s]) begin
          rsv_slot[w] = slot_t'(s);
          found = 1'b1;
        end
      end
      if (rsv_valid[w] && found) begin
        rsv_grant[w] = 1'b1;
        free_left[rsv_core[w]][rsv_slot[w]] = 1'b0;
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic [RSP_LINES-1:0] head_ok;
    slot_t head;
    rsp_line_t line;
    logic two_beat;
    logic last_beat;
    logic [RSP_LINES-1:0][RSP_LINES-1:0] older_d;

    for (genvar s = 0; s < RSP_LINES; s++) begin : g_slot
      logic [NUM_WRITERS-1:0] rsv_hit;
      logic [NUM_WRITERS-1:0] wr_hit;
      logic [NUM_WRITERS-1:0] cancel_hit;
      rsp_line_t wr_data;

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
        end else if (|rsv_hit) begin
          slot_state_q[c][s] <= SLOT_RESERVED;
        end else if (|wr_hit) begin
          slot_state_q[c][s] <= SLOT_WRITTEN;
        end else if ((|cancel_hit) || slot_leave[c][s]) begin
          slot_state_q[c][s] <= SLOT_FREE;
        end
      end

      always_ff @(posedge clk) begin
        if (|wr_hit) slot_line_q[c][s] <= wr_data;
      end
    end

    // age order, writes of one cycle ranked by writer number
    always_comb begin
      logic [RSP_LINES-1:0] so_far;
      so_far  = slot_written[c] & ~slot_leave[c];
      older_d = older_q[c];
      for (int w = 0; w < NUM_WRITERS; w++) begin
        if (wr_valid[w] && (wr_core[w] == core_t'(c))) begin
          for (int i = 0; i < RSP_LINES; i++) begin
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
      for (int s = 0; s < RSP_LINES; s++) begin
        head_ok[s] = slot_written[c][s];
        for (int i = 0; i < RSP_LINES; i++) begin
          if (slot_written[c][i] && older_q[c][i][s]) head_ok[s] = 1'b0;
        end
      end
      for (int s = RSP_LINES - 1; s >= 0; s--) begin
        if (head_ok[s]) head = slot_t'(s);
      end
    end

    assign line = slot_line_q[c][head];
    assign two_beat = (line.op == RSP_DATAS) || (line.op == RSP_DATAE) || (line.op == RSP_DATAM);
    assign last_beat = !two_beat || beat_q[c];

    assign core_rsp_valid[c] = |slot_written[c];
    assign core_rsp_op[c] = line.op;
    assign core_rsp_id[c] = line.id;
    assign core_rsp_addr[c] = {line.addr, LINE_OFFSET_W'(0)};
    assign core_rsp_beat[c] = beat_q[c];
    assign core_rsp_data[c] = beat_q[c] ? line.data[LINE_W-1:BEAT_W] : line.data[BEAT_W-1:0];
    assign core_rsp_poison[c] = line.poison[beat_q[c]];

    for (genvar s = 0; s < RSP_LINES; s++) begin : g_leave
      assign slot_leave[c][s] = core_rsp_valid[c] && core_rsp_ready[c] && last_beat &&
          (head == slot_t'(s));
    end

    always_ff @(posedge clk) begin
      if (!rst_n) beat_q[c] <= 1'b0;
      else if (core_rsp_valid[c] && core_rsp_ready[c]) beat_q[c] <= !last_beat;
    end
  end

  // snoop queues, tracker and forward handler taking turns
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_snp
    logic [1:0] cand;
    logic [1:0] gnt;
    logic gnt_idx;
    logic gnt_valid;
    logic in_ready;
    snp_entry_t in_entry;
    snp_entry_t out_entry;
    logic [SNP_W-1:0] out_data;

    assign cand = {snp_fwd[c].valid, snp_trk[c].valid};
    assign snp_trk[c].ready = gnt[0] && in_ready;
    assign snp_fwd[c].ready = gnt[1] && in_ready;
    assign in_entry.op = gnt_idx ? snp_fwd[c].snp.op : snp_trk[c].snp.op;
    assign in_entry.addr = gnt_idx ? snp_fwd[c].snp.addr : snp_trk[c].snp.addr;
    assign in_entry.tag = gnt_idx ? snp_fwd[c].snp.tag : snp_trk[c].snp.tag;

    bd_rr_arb #(
        .N(2)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(cand),
        .advance(in_ready),
        .gnt(gnt),
        .gnt_idx(gnt_idx),
        .gnt_valid(gnt_valid)
    );

    bd_fifo #(
        .WIDTH(SNP_W),
        .DEPTH(SNP_QUEUE_DEPTH)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(gnt_valid),
        .in_ready(in_ready),
        .in_data(in_entry),
        .out_valid(core_snp_valid[c]),
        .out_ready(core_snp_ready[c]),
        .out_data(out_data),
        // verilator lint_off PINCONNECTEMPTY
        // the fill level is not needed, in_ready says enough
        .count()
        // verilator lint_on PINCONNECTEMPTY
    );

    assign out_entry = snp_entry_t'(out_data);
    assign core_snp_op[c] = out_entry.op;
    assign core_snp_addr[c] = {out_entry.addr, LINE_OFFSET_W'(0)};
    assign core_snp_tag[c] = out_entry.tag;
  end

endmodule
