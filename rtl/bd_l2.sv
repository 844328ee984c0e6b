module bd_l2
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic apb_rst_n,
    input logic por_n,
    input logic [CLUSTER_W-1:0] cluster_id,

    // core request
    input  logic [NUM_CORES-1:0]               core_req_valid,
    output logic [NUM_CORES-1:0]               core_req_ready,
    input  logic [NUM_CORES-1:0][         1:0] core_req_op,
    input  logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_req_id,
    input  logic [NUM_CORES-1:0][    PA_W-1:0] core_req_addr,

    // core response
    output logic [NUM_CORES-1:0]               core_rsp_valid,
    input  logic [NUM_CORES-1:0]               core_rsp_ready,
    output logic [NUM_CORES-1:0][         2:0] core_rsp_op,
    output logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_rsp_id,
    output logic [NUM_CORES-1:0][    PA_W-1:0] core_rsp_addr,
    output logic [NUM_CORES-1:0]               core_rsp_beat,
    output logic [NUM_CORES-1:0][  BEAT_W-1:0] core_rsp_data,
    output logic [NUM_CORES-1:0]               core_rsp_poison,

    // core snoop
    output logic [NUM_CORES-1:0]                core_snp_valid,
    input  logic [NUM_CORES-1:0]                core_snp_ready,
    output logic [NUM_CORES-1:0]                core_snp_op,
    output logic [NUM_CORES-1:0][     PA_W-1:0] core_snp_addr,
    output logic [NUM_CORES-1:0][SNP_TAG_W-1:0] core_snp_tag,

    // core snoop response and write-back
    input  logic [NUM_CORES-1:0]                core_srsp_valid,
    output logic [NUM_CORES-1:0]                core_srsp_ready,
    input  logic [NUM_CORES-1:0][          1:0] core_srsp_op,
    input  logic [NUM_CORES-1:0][ TXN_ID_W-1:0] core_srsp_id,
    input  logic [NUM_CORES-1:0][SNP_TAG_W-1:0] core_srsp_tag,
    input  logic [NUM_CORES-1:0][     PA_W-1:0] core_srsp_addr,
    input  logic [NUM_CORES-1:0]                core_srsp_beat,
    input  logic [NUM_CORES-1:0][   BEAT_W-1:0] core_srsp_data,
    input  logic [NUM_CORES-1:0]                core_srsp_poison,

    // fabric out
    output logic                 fab_req_out_valid,
    input  logic                 fab_req_out_ready,
    output logic [FAB_MSG_W-1:0] fab_req_out_msg,
    output logic                 fab_rsp_out_valid,
    input  logic                 fab_rsp_out_ready,
    output logic [FAB_MSG_W-1:0] fab_rsp_out_msg,
    output logic                 fab_dat_out_valid,
    input  logic                 fab_dat_out_ready,
    output logic [FAB_DAT_W-1:0] fab_dat_out_msg,

    // fabric in
    input  logic                 fab_fwd_in_valid,
    output logic                 fab_fwd_in_ready,
    input  logic [FAB_MSG_W-1:0] fab_fwd_in_msg,
    input  logic                 fab_rsp_in_valid,
    output logic                 fab_rsp_in_ready,
    input  logic [FAB_MSG_W-1:0] fab_rsp_in_msg,
    input  logic                 fab_dat_in_valid,
    output logic                 fab_dat_in_ready,
    input  logic [FAB_DAT_W-1:0] fab_dat_in_msg,

    // registers
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq
);

  localparam int NUM_RSP_WRITERS = NUM_BANKS + 1;
  localparam int RAC_RSP_WRITER = NUM_BANKS;

  // error sources
  localparam int ERR_INGRESS = 0;
  localparam int ERR_TRACKER = 1;
  localparam int ERR_RAC_DAT = 2;
  localparam int ERR_WBB = 3;
  localparam int ERR_FWD = 4;
  localparam int ERR_FAB_FWD = 5;
  localparam int ERR_FAB_RSP = 6;
  localparam int ERR_FAB_DAT = 7;
  localparam int ERR_CTL = 8;
  localparam int ERR_RAC_RSP = 9;
  localparam int ERR_BANK0 = 10;
  localparam int NUM_ERR_SRC = ERR_BANK0 + NUM_BANKS;

  // outputs take part in no transfer while the cache is in reset
  logic [NUM_CORES-1:0] core_rsp_valid_unit;
  logic [NUM_CORES-1:0] core_rsp_ready_unit;
  logic [NUM_CORES-1:0] core_snp_valid_unit;
  logic [NUM_CORES-1:0] core_snp_ready_unit;
  logic fab_req_out_valid_unit;
  logic fab_req_out_ready_unit;
  logic fab_rsp_out_valid_unit;
  logic fab_rsp_out_ready_unit;
  logic fab_dat_out_valid_unit;
  logic fab_dat_out_ready_unit;
  assign core_rsp_valid = core_rsp_valid_unit & {NUM_CORES{rst_n}};
  assign core_rsp_ready_unit = core_rsp_ready & {NUM_CORES{rst_n}};
  assign core_snp_valid = core_snp_valid_unit & {NUM_CORES{rst_n}};
  assign core_snp_ready_unit = core_snp_ready & {NUM_CORES{rst_n}};
  assign fab_req_out_valid = fab_req_out_valid_unit & rst_n;
  assign fab_req_out_ready_unit = fab_req_out_ready & rst_n;
  assign fab_rsp_out_valid = fab_rsp_out_valid_unit & rst_n;
  assign fab_rsp_out_ready_unit = fab_rsp_out_ready & rst_n;
  assign fab_dat_out_valid = fab_dat_out_valid_unit & rst_n;
  assign fab_dat_out_ready_unit = fab_dat_out_ready & rst_n;

  // unit interfaces
  bd_cfg_if cfg ();
  bd_init_if init ();
  bd_trk_alloc_if trk_alloc ();
  bd_wake_if wake ();
  bd_wbb_read_if wbb_read ();

  bd_req_if new_req[NUM_BANKS] ();
  bd_pass_if wb_pass[NUM_BANKS] ();
  bd_pass_if fill_pass[NUM_BANKS] ();
  bd_pass_if done_pass[NUM_BANKS] ();
  bd_pass_if replay_pass[NUM_BANKS] ();
  bd_pass_if fwd_pass[NUM_BANKS] ();
  bd_evt_if bank_evt[NUM_BANKS] ();
  bd_lookup_if lookup[NUM_BANKS] ();
  bd_wbb_alloc_if wbb_alloc[NUM_BANKS] ();
  bd_fwd_data_if fwd_data[NUM_BANKS] ();
  bd_rsp_if rsp_wr[NUM_RSP_WRITERS] ();

  bd_snp_if snp_trk[NUM_CORES] ();
  bd_snp_if snp_fwd[NUM_CORES] ();
  bd_srsp_if srsp_trk[NUM_CORES] ();
  bd_srsp_ctl_if trk_srsp[NUM_CORES] ();
  bd_pass_ctl_if trk_done[NUM_BANKS] ();
  bd_pass_ctl_if trk_replay[NUM_BANKS] ();
  bd_snp_data_if snp_data ();
  line_t snp_line[NUM_BANKS];
  bd_srsp_if srsp_fwd[NUM_CORES] ();

  bd_fab_tx_if rac_req ();
  bd_fab_tx_if rac_rsp ();
  bd_fab_tx_if fwd_rsp ();
  bd_fab_tx_if ctl_rsp ();
  bd_fab_tx_if fwd_dat ();
  bd_fab_tx_if wbb_dat ();
  bd_line_hold_if line_hold ();
  bd_fab_rx_if to_fwd ();
  bd_fab_rx_if to_rac_rsp ();
  bd_fab_rx_if to_rac_dat ();
  bd_fab_rx_if rac_dat_port ();
  bd_fab_rx_if to_wbb ();
  bd_fab_rx_if to_ctl ();

  bd_err_if err[NUM_ERR_SRC] ();

  // core side
  bd_core_ingress u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .init(init.user),
      .core_req_valid(core_req_valid),
      .core_req_ready(core_req_ready),
      .core_req_op(core_req_op),
      .core_req_id(core_req_id),
      .core_req_addr(core_req_addr),
      .core_srsp_valid(core_srsp_valid),
      .core_srsp_ready(core_srsp_ready),
      .core_srsp_op(core_srsp_op),
      .core_srsp_id(core_srsp_id),
      .core_srsp_tag(core_srsp_tag),
      .core_srsp_addr(core_srsp_addr),
      .core_srsp_beat(core_srsp_beat),
      .core_srsp_data(core_srsp_data),
      .core_srsp_poison(core_srsp_poison),
      .rsp_full(rsp_wr[0].rsp_full),
      .req_out(new_req),
      .wb_out(wb_pass),
      .trk_alloc(trk_alloc.ingress),
      .srsp_trk(srsp_trk),
      .srsp_fwd(srsp_fwd),
      .evt(bank_evt),
      .err(err[ERR_INGRESS])
  );

  bd_core_egress u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .rsp_wr(rsp_wr),
      .snp_trk(snp_trk),
      .snp_fwd(snp_fwd),
      .core_rsp_valid(core_rsp_valid_unit),
      .core_rsp_ready(core_rsp_ready_unit),
      .core_rsp_op(core_rsp_op),
      .core_rsp_id(core_rsp_id),
      .core_rsp_addr(core_rsp_addr),
      .core_rsp_beat(core_rsp_beat),
      .core_rsp_data(core_rsp_data),
      .core_rsp_poison(core_rsp_poison),
      .core_snp_valid(core_snp_valid_unit),
      .core_snp_ready(core_snp_ready_unit),
      .core_snp_op(core_snp_op),
      .core_snp_addr(core_snp_addr),
      .core_snp_tag(core_snp_tag)
  );

  // banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    bd_bank #(
        .BANK(bank)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .init(init.user),
        .cfg(cfg.user),
        .new_req(new_req[bank]),
        .fill(fill_pass[bank]),
        .done(done_pass[bank]),
        .fwd(fwd_pass[bank]),
        .wb(wb_pass[bank]),
        .replay(replay_pass[bank]),
        .lookup(lookup[bank]),
        .evt(bank_evt[bank]),
        .rsp(rsp_wr[bank]),
        .wbb(wbb_alloc[bank]),
        .fwd_data(fwd_data[bank]),
        .err(err[ERR_BANK0+bank])
    );
  end

  // transaction units
  bd_tracker u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(trk_alloc.trk),
      .lookup(lookup),
      .evt(bank_evt),
      .done(trk_done),
      .replay(trk_replay),
      .snp(snp_trk),
      .srsp(trk_srsp),
      .snp_data(snp_data.trk),
      .wake(wake.trk),
      .rsp_full(rsp_wr[0].rsp_full),
      .err(err[ERR_TRACKER])
  );

  bd_snp_data u_snp_data (
      .clk(clk),
      .rst_n(rst_n),
      .srsp(srsp_trk),
      .ctl(snp_data.data),
      .pass_data(snp_line)
  );

  // the tracker takes SRSP messages without their data
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_trk_srsp
    assign trk_srsp[core].valid = srsp_trk[core].valid;
    assign trk_srsp[core].srsp = srsp_ctl(srsp_trk[core].srsp);
    assign srsp_trk[core].ready = trk_srsp[core].ready;
  end

  // tracker passes with their lines
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_trk_pass
    assign done_pass[bank].valid = trk_done[bank].valid;
    assign done_pass[bank].pass = join_pass(trk_done[bank].pass, snp_line[bank]);
    assign trk_done[bank].ready = done_pass[bank].ready;
    assign replay_pass[bank].valid = trk_replay[bank].valid;
    assign replay_pass[bank].pass = join_pass(trk_replay[bank].pass, '0);
    assign trk_replay[bank].ready = replay_pass[bank].ready;
  end

  bd_rac u_rac (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.user),
      .evt(bank_evt),
      .fill(fill_pass),
      .req_out(rac_req),
      .rsp_out(rac_rsp),
      .line_hold(line_hold),
      .rsp_in(to_rac_rsp),
      .dat_port(rac_dat_port),
      .dat_in(to_rac_dat),
      .rsp(rsp_wr[RAC_RSP_WRITER]),
      .wake(wake.rac),
      .err_dat(err[ERR_RAC_DAT]),
      .err_rsp(err[ERR_RAC_RSP])
  );

  bd_wbb u_wbb (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.user),
      .alloc(wbb_alloc),
      .lookup(lookup),
      .rd(wbb_read.wbb),
      .dat_out(wbb_dat),
      .rsp_in(to_wbb),
      .wake(wake.wbb),
      .err(err[ERR_WBB])
  );

  bd_fwd u_fwd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.user),
      .fwd_in(to_fwd),
      .pass(fwd_pass),
      .evt(bank_evt),
      .fwd_data(fwd_data),
      .wbb_rd(wbb_read.fwd_h),
      .snp(snp_fwd),
      .srsp(srsp_fwd),
      .wake(wake.fwd_h),
      .rsp_out(fwd_rsp),
      .dat_out(fwd_dat),
      .lookup(lookup),
      .err(err[ERR_FWD])
  );

  // fabric side
  bd_fab_in u_fab_in (
      .clk(clk),
      .rst_n(rst_n),
      .init(init.user),
      .cfg(cfg.user),
      .fab_fwd_in_valid(fab_fwd_in_valid),
      .fab_fwd_in_ready(fab_fwd_in_ready),
      .fab_fwd_in_msg(fab_fwd_in_msg),
      .fab_rsp_in_valid(fab_rsp_in_valid),
      .fab_rsp_in_ready(fab_rsp_in_ready),
      .fab_rsp_in_msg(fab_rsp_in_msg),
      .fab_dat_in_valid(fab_dat_in_valid),
      .fab_dat_in_ready(fab_dat_in_ready),
      .fab_dat_in_msg(fab_dat_in_msg),
      .to_fwd(to_fwd),
      .to_rac_rsp(to_rac_rsp),
      .to_rac_dat(to_rac_dat),
      .dat_port(rac_dat_port),
      .to_wbb(to_wbb),
      .to_ctl(to_ctl),
      .err_fwd(err[ERR_FAB_FWD]),
      .err_rsp(err[ERR_FAB_RSP]),
      .err_dat(err[ERR_FAB_DAT])
  );

  bd_fab_out u_fab_out (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.user),
      .rac_req(rac_req),
      .rac_rsp(rac_rsp),
      .fwd_rsp(fwd_rsp),
      .ctl_rsp(ctl_rsp),
      .fwd_dat(fwd_dat),
      .wbb_dat(wbb_dat),
      .hold(line_hold),
      .fab_req_out_valid(fab_req_out_valid_unit),
      .fab_req_out_ready(fab_req_out_ready_unit),
      .fab_req_out_msg(fab_req_out_msg),
      .fab_rsp_out_valid(fab_rsp_out_valid_unit),
      .fab_rsp_out_ready(fab_rsp_out_ready_unit),
      .fab_rsp_out_msg(fab_rsp_out_msg),
      .fab_dat_out_valid(fab_dat_out_valid_unit),
      .fab_dat_out_ready(fab_dat_out_ready_unit),
      .fab_dat_out_msg(fab_dat_out_msg)
  );

  // registers, log and reset sequencing
  epoch_t epoch;
  logic [NUM_ERR_SRC-1:0] err_valid;
  err_rec_t [NUM_ERR_SRC-1:0] err_rec;

  for (genvar source = 0; source < NUM_ERR_SRC; source++) begin : g_err
    assign err_valid[source] = err[source].valid;
    assign err_rec[source]   = err[source].rec;
  end

  bd_reset_ctl u_reset_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .por_n(por_n),
      .cluster_id(cluster_id),
      .epoch(epoch),
      .init(init.ctl),
      .rsp_out(ctl_rsp),
      .rsp_in(to_ctl),
      .err(err[ERR_CTL])
  );

  bd_regs #(
      .NUM_ERR_SRC(NUM_ERR_SRC)
  ) u_regs (
      .clk(clk),
      .apb_rst_n(apb_rst_n),
      .cluster_id(cluster_id),
      .epoch(epoch),
      .init(init.user),
      .cfg(cfg.regs),
      .err_valid(err_valid),
      .err_rec(err_rec),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

endmodule
