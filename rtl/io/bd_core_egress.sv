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

  typedef struct packed {
    core_snp_op_e op;
    line_addr_t addr;
    snp_tag_t tag;
  } snp_entry_t;

  localparam int SNP_W = $bits(snp_entry_t);
  localparam int RSP_LINE_W = $bits(rsp_line_t);

  // flat views of the writer ports
  core_vec_t rsp_full;
  logic [NUM_WRITERS-1:0] rsv_valid;
  core_t [NUM_WRITERS-1:0] rsv_core;
  logic [NUM_WRITERS-1:0] rsv_grant;
  slot_t [NUM_WRITERS-1:0] rsv_slot;
  logic [NUM_WRITERS-1:0] wr_valid;
  core_t [NUM_WRITERS-1:0] wr_core;
  slot_t [NUM_WRITERS-1:0] wr_slot;
  rsp_line_t [NUM_WRITERS-1:0] wr_line;
  logic [NUM_WRITERS-1:0] cancel_valid;
  core_t [NUM_WRITERS-1:0] cancel_core;
  slot_t [NUM_WRITERS-1:0] cancel_slot;

  for (genvar w = 0; w < NUM_WRITERS; w++) begin : g_writer_if
    assign rsp_wr[w].rsp_full = rsp_full;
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

  // response buffers
  logic [NUM_CORES-1:0] line_valid;
  logic [NUM_CORES-1:0][RSP_LINE_W-1:0] line_data;
  logic [NUM_CORES-1:0] line_pop;
  // the slot index matters only to the checker
  // verilator lint_off UNUSEDSIGNAL
  slot_t [NUM_CORES-1:0] line_slot;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_CORES-1:0] beat_q;

  bd_rsp_buffer #(
      .NUM_CORES(NUM_CORES),
      .CORE_W(CORE_W),
      .NUM_BANKS(NUM_BANKS),
      .LINES(RSP_LINES),
      .LINE_W(RSP_LINE_W)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .rsp_full(rsp_full),
      .rsv_valid(rsv_valid),
      .rsv_core(rsv_core),
      .grant(rsv_grant),
      .grant_slot(rsv_slot),
      .wr_valid(wr_valid),
      .wr_core(wr_core),
      .wr_slot(wr_slot),
      .wr_line(wr_line),
      .cancel_valid(cancel_valid),
      .cancel_core(cancel_core),
      .cancel_slot(cancel_slot),
      .out_valid(line_valid),
      .out_line(line_data),
      .out_slot(line_slot),
      .out_pop(line_pop)
  );

  // two beats a data line
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    rsp_line_t line;
    logic two_beat;
    logic last_beat;

    assign line = rsp_line_t'(line_data[c]);
    assign two_beat = (line.op == RSP_DATAS) || (line.op == RSP_DATAE) || (line.op == RSP_DATAM);
    assign last_beat = !two_beat || beat_q[c];

    assign core_rsp_valid[c] = line_valid[c];
    assign core_rsp_op[c] = line.op;
    assign core_rsp_id[c] = line.id;
    assign core_rsp_addr[c] = {line.addr, LINE_OFFSET_W'(0)};
    assign core_rsp_beat[c] = beat_q[c];
    assign core_rsp_data[c] = beat_q[c] ? line.data[LINE_W-1:BEAT_W] : line.data[BEAT_W-1:0];
    assign core_rsp_poison[c] = line.poison[beat_q[c]];
    assign line_pop[c] = core_rsp_valid[c] && core_rsp_ready[c] && last_beat;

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
