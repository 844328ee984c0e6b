module bd_fab_out
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bd_cfg_if.user cfg,

    bd_fab_tx_if.dst rac_req,
    bd_fab_tx_if.dst rac_rsp,
    bd_fab_tx_if.dst fwd_rsp,
    bd_fab_tx_if.dst ctl_rsp,
    bd_fab_tx_if.dst fwd_dat,
    bd_fab_tx_if.dst wbb_dat,
    bd_line_hold_if.port hold,

    output logic fab_req_out_valid,
    input logic fab_req_out_ready,
    output logic [FAB_MSG_W-1:0] fab_req_out_msg,
    output logic fab_rsp_out_valid,
    input logic fab_rsp_out_ready,
    output logic [FAB_MSG_W-1:0] fab_rsp_out_msg,
    output logic fab_dat_out_valid,
    input logic fab_dat_out_ready,
    output logic [FAB_DAT_W-1:0] fab_dat_out_msg
);

  localparam int NUM_RSP_SRC = 3;
  localparam int NUM_DAT_SRC = 2;
  localparam logic [1:0] RSP_SRC_RAC = 2'd0;
  localparam logic [1:0] RSP_SRC_FWD = 2'd1;
  localparam logic [1:0] RSP_SRC_CTL = 2'd2;

  node_t own_node;

  assign own_node = {1'b0, cfg.cluster_id};

  function automatic fab_msg_t stamp_msg(input fab_hdr_t hdr, input node_t src);
    fab_hdr_t stamped;
    stamped = hdr;
    stamped.src = src;
    stamp_msg.hdr = stamped;
    stamp_msg.crc = crc_hdr(stamped);
  endfunction

  // an Unblock of the line waits in the rsp queue
  logic req_unblock_due;
  logic dat_unblock_due;

  // req vnet, one source, through a port register
  logic req_port_free;
  logic req_line_wait;
  logic req_direct;
  logic req_buf_valid;
  logic req_buf_in_ready;
  logic [FAB_MSG_W-1:0] req_buf_msg;
  logic req_valid_q;
  fab_msg_t req_msg_q;
  fab_msg_t req_msg;

  assign req_msg = stamp_msg(rac_req.hdr, own_node);

  // a message about a line whose Unblock has not left stays off the port
  assign hold.req_addr = req_msg_q.hdr.addr;
  assign req_line_wait = hold.req_hold || req_unblock_due;
  assign req_port_free = !req_valid_q || (fab_req_out_ready && !req_line_wait);

  // An offer goes straight into the port register, CRC and all, when nothing
  // waits ahead of it. That saves a cycle on every miss.
  assign req_direct = !req_buf_valid && req_port_free;
  assign rac_req.ready = req_direct || req_buf_in_ready;

  bd_fifo #(
      .WIDTH(FAB_MSG_W),
      .DEPTH(2)
  ) u_req_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rac_req.valid && !req_direct),
      .in_ready(req_buf_in_ready),
      .in_data(req_msg),
      .out_valid(req_buf_valid),
      .out_ready(req_port_free),
      .out_data(req_buf_msg),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed, in_ready says enough
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk) begin
    if (!rst_n) req_valid_q <= 1'b0;
    else if (req_port_free) req_valid_q <= req_buf_valid || rac_req.valid;
  end

  always_ff @(posedge clk) begin
    if (req_port_free) req_msg_q <= req_buf_valid ? req_buf_msg : req_msg;
  end

  assign fab_req_out_valid = req_valid_q && !req_line_wait;
  assign fab_req_out_msg   = req_msg_q;

  // rsp vnet: rac, forward handler, reset control
  logic [NUM_RSP_SRC-1:0] rsp_cand;
  logic fwd_dat_empty;
  logic ctl_inside_q;
  logic [NUM_RSP_SRC-1:0] rsp_gnt;
  logic [1:0] rsp_gnt_idx;
  logic rsp_gnt_valid;
  logic rsp_in_ready;
  fab_hdr_t rsp_hdr;
  fab_msg_t rsp_msg;
  logic rsp_push;
  logic rsp_head_valid;
  logic [1:0] rsp_head_src;
  fab_msg_t rsp_head_msg;
  logic rsp_fire;
  logic [1:0] rsp_count;
  logic rsp_last_unblock_q;
  line_addr_t rsp_last_addr_q;
  logic unblock_head;
  logic unblock_second;

  // A forward's answer to the home waits until the forward handler's DAT messages have left
  // the port, so a cache reset can never drop the data after the home has its answer. Only
  // the handler's own messages are waited for, because write-backs can keep the buffer busy.
  assign rsp_cand = {ctl_rsp.valid && !ctl_inside_q, fwd_rsp.valid && fwd_dat_empty, rac_rsp.valid};
  assign rac_rsp.ready = rsp_gnt[RSP_SRC_RAC] && rsp_in_ready;
  assign fwd_rsp.ready = rsp_gnt[RSP_SRC_FWD] && rsp_in_ready;

  // The ClusterReset is taken from the reset control only when it leaves the
  // port, because the controller times the ack from then. It is passed over
  // while its copy waits in the queue.
  assign ctl_rsp.ready = rsp_fire && (rsp_head_src == RSP_SRC_CTL);

  always_comb begin
    case (rsp_gnt_idx)
      RSP_SRC_FWD: rsp_hdr = fwd_rsp.hdr;
      RSP_SRC_CTL: rsp_hdr = ctl_rsp.hdr;
      default: rsp_hdr = rac_rsp.hdr;
    endcase
  end

  assign rsp_msg = stamp_msg(rsp_hdr, own_node);

  bd_rr_arb #(
      .N(NUM_RSP_SRC)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(rsp_cand),
      .advance(rsp_in_ready),
      .gnt(rsp_gnt),
      .gnt_idx(rsp_gnt_idx),
      .gnt_valid(rsp_gnt_valid)
  );

  // each entry is marked with its source
  bd_fifo #(
      .WIDTH(FAB_MSG_W + 2),
      .DEPTH(2)
  ) u_rsp_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_gnt_valid),
      .in_ready(rsp_in_ready),
      .in_data({rsp_gnt_idx, rsp_msg}),
      .out_valid(rsp_head_valid),
      .out_ready(fab_rsp_out_ready),
      .out_data({rsp_head_src, rsp_head_msg}),
      .count(rsp_count)
  );

  assign fab_rsp_out_valid = rsp_head_valid;
  assign fab_rsp_out_msg = rsp_head_msg;
  assign rsp_push = rsp_gnt_valid && rsp_in_ready;
  assign rsp_fire = rsp_head_valid && fab_rsp_out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) ctl_inside_q <= 1'b0;
    else if (rsp_push && rsp_gnt_idx == RSP_SRC_CTL) ctl_inside_q <= 1'b1;
    else if (ctl_rsp.ready) ctl_inside_q <= 1'b0;
  end

  // Unblocks in the queue: the head, and with two entries the one taken last
  always_ff @(posedge clk) begin
    if (!rst_n) rsp_last_unblock_q <= 1'b0;
    else if (rsp_push) rsp_last_unblock_q <= (rsp_gnt_idx == RSP_SRC_RAC);
  end

  always_ff @(posedge clk) begin
    if (rsp_push) rsp_last_addr_q <= rsp_hdr.addr;
  end

  assign unblock_head = rsp_head_valid && (rsp_head_src == RSP_SRC_RAC);

  // the RAC frees an entry for its next request once the Unblock has left
  assign hold.unblock_sent = rsp_fire && (rsp_head_src == RSP_SRC_RAC);
  assign hold.unblock_entry = rsp_head_msg.hdr.tag.entry;
  assign unblock_second = (rsp_count == 2'd2) && rsp_last_unblock_q;
  assign req_unblock_due = line_due(
      req_msg_q.hdr.addr, unblock_head, rsp_head_msg.hdr.addr, unblock_second, rsp_last_addr_q
  );

  function automatic logic line_due(input line_addr_t addr, input logic head_due,
                                    input line_addr_t head_addr, input logic second_due,
                                    input line_addr_t second_addr);
    line_due = (head_due && head_addr == addr) || (second_due && second_addr == addr);
  endfunction

  // dat vnet: forward handler, write-back buffer
  logic [NUM_DAT_SRC-1:0] dat_cand;
  logic [NUM_DAT_SRC-1:0] dat_gnt;
  logic dat_gnt_idx;
  logic dat_gnt_valid;
  logic dat_in_ready;
  fab_hdr_t dat_hdr;
  line_t dat_data;
  logic dat_poison;
  fab_dat_t dat_msg;
  logic [FAB_DAT_W:0] dat_buf_out;
  logic dat_head_valid;
  fab_dat_t dat_head_msg;
  logic dat_line_wait;
  logic dat_out_fwd;
  logic fwd_dat_push;
  logic fwd_dat_pop;
  logic [1:0] fwd_dat_count_q;

  assign dat_cand = {wbb_dat.valid, fwd_dat.valid};
  assign fwd_dat.ready = dat_gnt[0] && dat_in_ready;
  assign wbb_dat.ready = dat_gnt[1] && dat_in_ready;

  assign dat_hdr = dat_gnt_idx ? wbb_dat.hdr : fwd_dat.hdr;
  assign dat_data = dat_gnt_idx ? wbb_dat.data : fwd_dat.data;
  assign dat_poison = dat_gnt_idx ? wbb_dat.poison : fwd_dat.poison;

  always_comb begin
    dat_msg.hdr = dat_hdr;
    dat_msg.hdr.src = own_node;
    dat_msg.data = dat_data;
    dat_msg.poison = dat_poison;
    dat_msg.crc = crc_dat(dat_msg.hdr, dat_data, dat_poison);
  end

  bd_rr_arb #(
      .N(NUM_DAT_SRC)
  ) u_dat_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(dat_cand),
      .advance(dat_in_ready),
      .gnt(dat_gnt),
      .gnt_idx(dat_gnt_idx),
      .gnt_valid(dat_gnt_valid)
  );

  // each entry is marked with its source
  bd_fifo #(
      .WIDTH(FAB_DAT_W + 1),
      .DEPTH(2)
  ) u_dat_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dat_gnt_valid),
      .in_ready(dat_in_ready),
      .in_data({!dat_gnt_idx, dat_msg}),
      .out_valid(dat_head_valid),
      .out_ready(fab_dat_out_ready && !dat_line_wait),
      .out_data(dat_buf_out),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed, in_ready says enough
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign {dat_out_fwd, dat_head_msg} = dat_buf_out;
  assign hold.dat_addr = dat_head_msg.hdr.addr;
  assign dat_unblock_due = line_due(
      dat_head_msg.hdr.addr, unblock_head, rsp_head_msg.hdr.addr, unblock_second, rsp_last_addr_q
  );
  assign dat_line_wait = hold.dat_hold || dat_unblock_due;
  assign fab_dat_out_valid = dat_head_valid && !dat_line_wait;
  assign fab_dat_out_msg = dat_head_msg;

  // forward handler messages in the buffer
  assign fwd_dat_push = fwd_dat.valid && fwd_dat.ready;
  assign fwd_dat_pop = fab_dat_out_valid && fab_dat_out_ready && dat_out_fwd;

  always_ff @(posedge clk) begin
    if (!rst_n) fwd_dat_count_q <= '0;
    else fwd_dat_count_q <= fwd_dat_count_q + 2'(fwd_dat_push) - 2'(fwd_dat_pop);
  end

  assign fwd_dat_empty = fwd_dat_count_q == '0;

endmodule
