module bd_core_srsp
  import bd_pkg::*;
#(
    parameter int CORE  = 0,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic open,

    input logic in_valid,
    output logic in_ready,
    input core_srsp_op_e in_op,
    input txn_id_t in_id,
    input snp_tag_t in_tag,
    input line_addr_t in_addr,
    input logic in_beat,
    input beat_t in_data,
    input logic in_poison,

    output srsp_line_t head,
    output srsp_line_t wb_head,
    output logic trk_valid,
    input logic trk_ready,
    output logic fwd_valid,
    input logic fwd_ready,
    output logic wb_valid,
    input logic wb_taken,
    output logic wb_wait,

    input logic [NUM_BANKS-1:0] evt_valid,
    input bank_evt_t [NUM_BANKS-1:0] evt_data,

    output logic err_valid,
    output err_rec_t err_rec,
    input logic err_taken
);

  localparam int SRSP_W = $bits(srsp_line_t);

  logic take;
  logic two_beat;
  logic beat_err;
  logic joins;
  logic completes;
  logic single;
  logic push;
  logic space;
  srsp_line_t message;
  logic queued;
  logic [SRSP_W-1:0] queue_head;
  logic pop;
  logic from_port;
  logic head_go;
  logic head_wb;
  logic head_fwd;
  logic taken;
  logic wb_done;

  logic pend_valid_q;
  core_srsp_op_e pend_op_q;
  snp_tag_t pend_tag_q;
  txn_id_t pend_id_q;
  line_addr_t pend_addr_q;
  beat_t pend_data_q;
  logic pend_poison_q;
  logic wb_wait_q;
  line_addr_t wb_wait_addr_q;
  bank_t wb_wait_bank_q;

  assign two_beat = (in_op == SRSP_SNPACKDATA) || (in_op == SRSP_WBDATA);
  assign in_ready = open && space && !err_valid;
  assign take = in_valid && in_ready;

  // beat assembly
  assign single = take && !in_beat && !two_beat;
  assign joins = in_beat && pend_valid_q && two_beat && (pend_op_q == in_op);
  assign completes = take && joins;
  assign beat_err = take && (in_beat ? !completes : pend_valid_q);
  assign push = single || completes;

  // The second beat is merged whether or not it is taken, which keeps open and the
  // queue space off the path from the port to the line outputs.
  always_comb begin
    message = '0;
    message.core = core_t'(CORE);
    message.op = in_op;
    message.tag = in_tag;
    message.id = in_id;
    message.addr = in_addr;
    if (joins) begin
      message.tag = pend_tag_q;
      message.id = pend_id_q;
      message.addr = pend_addr_q;
      message.poison = {in_poison, pend_poison_q};
      message.data = {in_data, pend_data_q};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
    end else if (take && !in_beat) begin
      pend_valid_q <= two_beat;
    end else if (completes) begin
      pend_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take && !in_beat && two_beat) begin
      pend_op_q <= in_op;
      pend_tag_q <= in_tag;
      pend_id_q <= in_id;
      pend_addr_q <= in_addr;
      pend_poison_q <= in_poison;
      pend_data_q <= in_data;
    end
  end

  // a beat out of order is dropped, and so is a half-built message cut off by a new beat 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
    end else if (beat_err) begin
      err_valid <= 1'b1;
    end else if (err_taken) begin
      err_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_err) begin
      err_rec.syndrome <= SYN_SRSP_BEAT;
      err_rec.source <= ERR_SRC_CORE;
      err_rec.msg_type <= 5'(in_beat ? in_op : pend_op_q);
      err_rec.src_node <= '0;
      err_rec.core <= core_t'(CORE);
      err_rec.addr <= in_beat ? in_addr : pend_addr_q;
    end
  end

  bd_fifo #(
      .WIDTH(SRSP_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push && !(from_port && taken)),
      .in_ready(space),
      .in_data(message),
      .out_valid(queued),
      .out_ready(pop),
      .out_data(queue_head),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed, in_ready says enough
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // retire in arrival order, nothing passes a write-back still in the bank
  // With the queue empty, a snoop response or GrantAck is offered in the cycle
  // it arrives, so a GrantAck frees its ID a cycle sooner. It is queued if not taken.
  assign from_port = !queued && push && (message.op != SRSP_WBDATA);
  assign head = queued ? srsp_line_t'(queue_head) : message;
  assign wb_head = srsp_line_t'(queue_head);
  assign head_go = (queued || from_port) && !wb_wait_q;
  assign head_wb = head.op == SRSP_WBDATA;
  assign head_fwd = (head.op != SRSP_GRANTACK) && head.tag[SNP_TAG_FWD_BIT];
  assign trk_valid = head_go && !head_wb && !head_fwd;
  assign fwd_valid = head_go && !head_wb && head_fwd;

  // a write-back is never offered from the port, so it is read from the queue alone
  assign wb_valid = queued && !wb_wait_q && (wb_head.op == SRSP_WBDATA);

  assign taken = (trk_valid && trk_ready) || (fwd_valid && fwd_ready);
  assign pop = queued && (taken || wb_taken);

  assign wb_done = evt_valid[wb_wait_bank_q] && (evt_data[wb_wait_bank_q].kind == EVT_WB_DONE) &&
      evt_data[wb_wait_bank_q].cores[CORE] && (evt_data[wb_wait_bank_q].addr == wb_wait_addr_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_wait_q <= 1'b0;
      wb_wait_addr_q <= '0;
      wb_wait_bank_q <= '0;
    end else if (wb_taken) begin
      wb_wait_q <= 1'b1;
      wb_wait_addr_q <= wb_head.addr;
      wb_wait_bank_q <= addr_bank(wb_head.addr);
    end else if (wb_done) begin
      wb_wait_q <= 1'b0;
    end
  end

  assign wb_wait = wb_wait_q;

endmodule
