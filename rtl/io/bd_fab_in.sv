module bd_fab_in
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bd_init_if.user init,
    bd_cfg_if.user cfg,

    input logic fab_fwd_in_valid,
    output logic fab_fwd_in_ready,
    input logic [FAB_MSG_W-1:0] fab_fwd_in_msg,
    input logic fab_rsp_in_valid,
    output logic fab_rsp_in_ready,
    input logic [FAB_MSG_W-1:0] fab_rsp_in_msg,
    input logic fab_dat_in_valid,
    output logic fab_dat_in_ready,
    input logic [FAB_DAT_W-1:0] fab_dat_in_msg,

    bd_fab_rx_if.src to_fwd,
    bd_fab_rx_if.src to_rac_rsp,
    bd_fab_rx_if.src to_rac_dat,
    bd_fab_rx_if.src dat_port,
    bd_fab_rx_if.src to_wbb,
    bd_fab_rx_if.src to_ctl,
    bd_err_if.src err_fwd,
    bd_err_if.src err_rsp,
    bd_err_if.src err_dat
);

  typedef struct packed {
    fab_hdr_t  hdr;
    syndrome_e syndrome;
  } fwd_entry_t;

  localparam int FWD_ENTRY_W = $bits(fwd_entry_t);

  // port checks up to the epoch, in the order they are logged
  // verilator lint_off UNUSEDSIGNAL
  // both functions read only some header fields
  function automatic syndrome_e port_check(input fab_hdr_t hdr, input logic crc_ok,
                                           input vnet_e port_vnet, input cluster_t own_cluster,
                                           input epoch_t epoch);
    logic known;
    logic to_cluster;
    logic src_ok;
    logic epoch_ok;

    case (hdr.msg_type)
      MSG_GETS, MSG_GETX, MSG_UPG, MSG_FWDGETS, MSG_FWDGETX, MSG_INV, MSG_UNBLOCK, MSG_FWDACK,
      MSG_SHACK, MSG_INVACK, MSG_NACKSD, MSG_CLRESET, MSG_GRANTX, MSG_NACK, MSG_WBACK,
      MSG_CLRESETACK, MSG_DATA, MSG_SHWB, MSG_PUTM:
      known = 1'b1;
      default: known = 1'b0;
    endcase

    case (hdr.msg_type)
      MSG_FWDGETS, MSG_FWDGETX, MSG_INV, MSG_GRANTX, MSG_NACK, MSG_WBACK, MSG_CLRESETACK, MSG_DATA:
      to_cluster = 1'b1;
      default: to_cluster = 1'b0;
    endcase

    // data may also come from another cluster that owned the line
    if (port_vnet == VNET_DAT) begin
      src_ok = (hdr.src == HOME_NODE) ||
          ((hdr.src < node_t'(NUM_CLUSTERS)) && (hdr.src != {1'b0, own_cluster}));
    end else begin
      src_ok = hdr.src == HOME_NODE;
    end

    case (hdr.msg_type)
      MSG_FWDGETS, MSG_FWDGETX, MSG_INV, MSG_CLRESETACK: epoch_ok = hdr.dst_epoch == epoch;
      default: epoch_ok = (hdr.tag.epoch == epoch) && (hdr.tag.cluster == own_cluster);
    endcase

    if (!crc_ok) port_check = SYN_CRC;
    else if (!known) port_check = SYN_BAD_TYPE;
    else if (!to_cluster || (msg_vnet(hdr.msg_type) != port_vnet)) port_check = SYN_BAD_VNET;
    else if (hdr.dst != {1'b0, own_cluster}) port_check = SYN_BAD_DST;
    else if (!src_ok) port_check = SYN_BAD_SRC;
    else if (!epoch_ok) port_check = SYN_STALE_EPOCH;
    else port_check = SYN_NONE;
  endfunction

  function automatic err_rec_t port_err(input fab_hdr_t hdr, input syndrome_e syndrome);
    port_err.syndrome = syndrome;
    port_err.source = ERR_SRC_FABRIC;
    port_err.msg_type = hdr.msg_type;
    port_err.src_node = hdr.src;
    port_err.core = '0;
    port_err.addr = hdr.addr;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  fab_msg_t  fwd_msg;
  fab_msg_t  rsp_msg;
  fab_dat_t  dat_msg;
  syndrome_e fwd_syndrome;
  syndrome_e rsp_syndrome;
  syndrome_e dat_syndrome;

  assign fwd_msg = fab_msg_t'(fab_fwd_in_msg);
  assign rsp_msg = fab_msg_t'(fab_rsp_in_msg);
  assign dat_msg = fab_dat_t'(fab_dat_in_msg);

  assign fwd_syndrome = port_check(
      fwd_msg.hdr, crc_hdr(fwd_msg.hdr) == fwd_msg.crc, VNET_FWD, cfg.cluster_id, cfg.epoch
  );
  assign rsp_syndrome = port_check(
      rsp_msg.hdr, crc_hdr(rsp_msg.hdr) == rsp_msg.crc, VNET_RSP, cfg.cluster_id, cfg.epoch
  );
  assign dat_syndrome = port_check(
      dat_msg.hdr,
      crc_dat(
          dat_msg.hdr, dat_msg.data, dat_msg.poison
      ) == dat_msg.crc,
      VNET_DAT,
      cfg.cluster_id,
      cfg.epoch
  );

  // fwd: two-entry stage, so the port ready comes from flops
  logic fwd_in_ready;
  logic fwd_out_valid;
  logic fwd_out_ready;
  logic fwd_ok;
  logic [FWD_ENTRY_W-1:0] fwd_out_data;
  fwd_entry_t fwd_entry;

  assign fab_fwd_in_ready = init.fabric_open && fwd_in_ready;

  bd_fifo #(
      .WIDTH(FWD_ENTRY_W),
      .DEPTH(2)
  ) u_fwd_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fab_fwd_in_valid && init.fabric_open),
      .in_ready(fwd_in_ready),
      .in_data({fwd_msg.hdr, fwd_syndrome}),
      .out_valid(fwd_out_valid),
      .out_ready(fwd_out_ready),
      .out_data(fwd_out_data),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed, in_ready says enough
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign fwd_entry = fwd_entry_t'(fwd_out_data);
  assign fwd_ok = fwd_entry.syndrome == SYN_NONE;
  assign fwd_out_ready = !fwd_ok || to_fwd.ready;

  assign to_fwd.valid = fwd_out_valid && fwd_ok;
  assign to_fwd.hdr = fwd_entry.hdr;
  assign to_fwd.data = '0;
  assign to_fwd.poison = 1'b0;
  assign err_fwd.valid = fwd_out_valid && !fwd_ok;
  assign err_fwd.rec = port_err(fwd_entry.hdr, fwd_entry.syndrome);

  // rsp: always taken, one register
  logic rsp_valid_q;
  fab_hdr_t rsp_hdr_q;
  syndrome_e rsp_syndrome_q;
  logic rsp_ok;

  assign fab_rsp_in_ready = init.fabric_open;

  always_ff @(posedge clk) begin
    if (!rst_n) rsp_valid_q <= 1'b0;
    else rsp_valid_q <= fab_rsp_in_valid && init.fabric_open;
  end

  always_ff @(posedge clk) begin
    if (fab_rsp_in_valid && init.fabric_open) begin
      rsp_hdr_q <= rsp_msg.hdr;
      rsp_syndrome_q <= rsp_syndrome;
    end
  end

  assign rsp_ok = rsp_syndrome_q == SYN_NONE;

  assign to_rac_rsp.valid = rsp_valid_q && rsp_ok &&
      ((rsp_hdr_q.msg_type == MSG_GRANTX) || (rsp_hdr_q.msg_type == MSG_NACK));
  assign to_rac_rsp.hdr = rsp_hdr_q;
  assign to_rac_rsp.data = '0;
  assign to_rac_rsp.poison = 1'b0;
  assign to_wbb.valid = rsp_valid_q && rsp_ok && (rsp_hdr_q.msg_type == MSG_WBACK);
  assign to_wbb.hdr = rsp_hdr_q;
  assign to_wbb.data = '0;
  assign to_wbb.poison = 1'b0;
  assign to_ctl.valid = rsp_valid_q && rsp_ok && (rsp_hdr_q.msg_type == MSG_CLRESETACK);
  assign to_ctl.hdr = rsp_hdr_q;
  assign to_ctl.data = '0;
  assign to_ctl.poison = 1'b0;
  assign err_rsp.valid = rsp_valid_q && !rsp_ok;
  assign err_rsp.rec = port_err(rsp_hdr_q, rsp_syndrome_q);

  // dat: always taken, one register, so the line reaches the RAC a cycle after the port
  logic dat_valid_q;
  fab_hdr_t dat_hdr_q;
  line_t dat_data_q;
  logic dat_poison_q;
  syndrome_e dat_syndrome_q;
  logic dat_ok;

  assign fab_dat_in_ready = init.fabric_open;

  always_ff @(posedge clk) begin
    if (!rst_n) dat_valid_q <= 1'b0;
    else dat_valid_q <= fab_dat_in_valid && init.fabric_open;
  end

  always_ff @(posedge clk) begin
    if (fab_dat_in_valid && init.fabric_open) begin
      dat_hdr_q <= dat_msg.hdr;
      dat_data_q <= dat_msg.data;
      dat_poison_q <= dat_msg.poison;
      dat_syndrome_q <= dat_syndrome;
    end
  end

  assign dat_ok = dat_syndrome_q == SYN_NONE;

  // the RAC checks the message against its entry while the port checks run
  assign dat_port.valid = fab_dat_in_valid && init.fabric_open;
  assign dat_port.hdr = dat_msg.hdr;
  assign dat_port.data = '0;
  assign dat_port.poison = 1'b0;

  assign to_rac_dat.valid = dat_valid_q && dat_ok;
  assign to_rac_dat.hdr = dat_hdr_q;
  assign to_rac_dat.data = dat_data_q;
  assign to_rac_dat.poison = dat_poison_q;
  assign err_dat.valid = dat_valid_q && !dat_ok;
  assign err_dat.rec = port_err(dat_hdr_q, dat_syndrome_q);

endmodule
