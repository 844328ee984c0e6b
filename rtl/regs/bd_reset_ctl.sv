module bd_reset_ctl
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic por_n,
    input cluster_t cluster_id,
    output epoch_t epoch,
    bd_init_if.ctl init,
    bd_fab_tx_if.src rsp_out,
    bd_fab_rx_if.dst rsp_in,
    bd_err_if.src err
);

  localparam int ACK_TIMEOUT = 4096;
  localparam int TIMER_W = $clog2(ACK_TIMEOUT);
  localparam int SWEEP_W = $clog2(SWEEP_CYCLES);

  typedef enum logic [1:0] {
    ST_SWEEP,
    ST_SEND,
    ST_WAIT,
    ST_OPEN
  } state_e;

  state_e state_q;
  logic [SWEEP_W-1:0] sweep_q;
  logic [TIMER_W-1:0] timer_q;
  logic ack_seen_q;
  logic fabric_open_q;
  logic ports_open_q;
  logic rst_n_q;
  logic ack_in;
  logic ack_current;
  logic ack_stale;
  logic ack_bad_type;
  logic sent;
  fab_hdr_t reset_hdr;

  // epoch, kept across cache resets
  always_ff @(posedge clk) begin
    if (!por_n) begin
      epoch   <= '0;
      rst_n_q <= 1'b0;
    end else begin
      rst_n_q <= rst_n;
      if (!rst_n && rst_n_q) epoch <= epoch + EPOCH_W'(1);
    end
  end

  // inbound acknowledgement
  assign rsp_in.ready = fabric_open_q;
  assign ack_in = rsp_in.valid && rsp_in.ready;
  assign ack_bad_type = ack_in && (rsp_in.hdr.msg_type != MSG_CLRESETACK);
  assign ack_stale = ack_in && !ack_bad_type && (rsp_in.hdr.dst_epoch != epoch);
  assign ack_current = ack_in && !ack_bad_type && !ack_stale;

  // outbound cluster reset
  always_comb begin
    reset_hdr = '0;
    reset_hdr.msg_type = MSG_CLRESET;
    reset_hdr.src = node_t'(cluster_id);
    reset_hdr.dst = HOME_NODE;
    reset_hdr.tag.cluster = cluster_id;
    reset_hdr.tag.epoch = epoch;
    reset_hdr.dst_epoch = epoch;
    reset_hdr.grant = GRANT_NONE;
  end

  assign rsp_out.valid = (state_q == ST_SEND);
  assign rsp_out.hdr = reset_hdr;
  assign rsp_out.data = '0;
  assign rsp_out.poison = 1'b0;
  assign sent = rsp_out.valid && rsp_out.ready;

  // sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_SWEEP;
      sweep_q <= '0;
      timer_q <= '0;
      ack_seen_q <= 1'b0;
      fabric_open_q <= 1'b0;
      ports_open_q <= 1'b0;
    end else begin
      case (state_q)
        ST_SWEEP: begin
          sweep_q <= sweep_q + SWEEP_W'(1);
          if (sweep_q == SWEEP_W'(SWEEP_CYCLES - 1)) begin
            state_q <= ST_SEND;
            fabric_open_q <= 1'b1;
          end
        end
        ST_SEND: begin
          // an ack can overtake a resend that is still waiting for the port
          if (ack_current) ack_seen_q <= 1'b1;
          if (sent) begin
            timer_q <= '0;
            if (ack_current || ack_seen_q) begin
              state_q <= ST_OPEN;
              ports_open_q <= 1'b1;
            end else begin
              state_q <= ST_WAIT;
            end
          end
        end
        ST_WAIT: begin
          timer_q <= timer_q + TIMER_W'(1);
          if (ack_current) begin
            state_q <= ST_OPEN;
            ports_open_q <= 1'b1;
          end else if (timer_q == TIMER_W'(ACK_TIMEOUT - 1)) begin
            state_q <= ST_SEND;
          end
        end
        default: ;
      endcase
    end
  end

  assign init.sweep_valid = (state_q == ST_SWEEP) && rst_n;
  assign init.sweep_set   = set_t'(sweep_q);
  // the reset is synchronous, so the ports are also closed in the first cycle it is asserted
  assign init.fabric_open = fabric_open_q && rst_n;
  assign init.ports_open  = ports_open_q && rst_n;

  // report a stale or misrouted ack, a duplicate of the current one is dropped quietly
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid <= 1'b0;
    end else begin
      err.valid <= ack_stale || ack_bad_type;
    end
  end

  always_ff @(posedge clk) begin
    if (ack_in) begin
      err.rec.syndrome <= ack_stale ? SYN_STALE_EPOCH : SYN_UNEXPECTED;
      err.rec.source <= ERR_SRC_FABRIC;
      err.rec.msg_type <= rsp_in.hdr.msg_type;
      err.rec.src_node <= rsp_in.hdr.src;
      err.rec.core <= '0;
      err.rec.addr <= rsp_in.hdr.addr;
    end
  end

endmodule
