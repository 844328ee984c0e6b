module bd_tlm_mon
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic apb_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic por_n,
    input logic [CLUSTER_W-1:0] cluster_id,

    input logic [NUM_CORES-1:0]               core_req_valid,
    input logic [NUM_CORES-1:0]               core_req_ready,
    input logic [NUM_CORES-1:0][         1:0] core_req_op,
    input logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_req_id,
    input logic [NUM_CORES-1:0][    PA_W-1:0] core_req_addr,

    input logic [NUM_CORES-1:0]               core_rsp_valid,
    input logic [NUM_CORES-1:0]               core_rsp_ready,
    input logic [NUM_CORES-1:0][         2:0] core_rsp_op,
    input logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_rsp_id,
    input logic [NUM_CORES-1:0][    PA_W-1:0] core_rsp_addr,
    input logic [NUM_CORES-1:0]               core_rsp_beat,
    input logic [NUM_CORES-1:0][  BEAT_W-1:0] core_rsp_data,
    input logic [NUM_CORES-1:0]               core_rsp_poison,

    input logic [NUM_CORES-1:0]                core_snp_valid,
    input logic [NUM_CORES-1:0]                core_snp_ready,
    input logic [NUM_CORES-1:0]                core_snp_op,
    input logic [NUM_CORES-1:0][     PA_W-1:0] core_snp_addr,
    input logic [NUM_CORES-1:0][SNP_TAG_W-1:0] core_snp_tag,

    input logic [NUM_CORES-1:0]                core_srsp_valid,
    input logic [NUM_CORES-1:0]                core_srsp_ready,
    input logic [NUM_CORES-1:0][          1:0] core_srsp_op,
    input logic [NUM_CORES-1:0][ TXN_ID_W-1:0] core_srsp_id,
    input logic [NUM_CORES-1:0][SNP_TAG_W-1:0] core_srsp_tag,
    input logic [NUM_CORES-1:0][     PA_W-1:0] core_srsp_addr,
    input logic [NUM_CORES-1:0]                core_srsp_beat,
    input logic [NUM_CORES-1:0][   BEAT_W-1:0] core_srsp_data,
    input logic [NUM_CORES-1:0]                core_srsp_poison,

    input logic                 fab_req_out_valid,
    input logic                 fab_req_out_ready,
    input logic [FAB_MSG_W-1:0] fab_req_out_msg,
    input logic                 fab_rsp_out_valid,
    input logic                 fab_rsp_out_ready,
    input logic [FAB_MSG_W-1:0] fab_rsp_out_msg,
    input logic                 fab_dat_out_valid,
    input logic                 fab_dat_out_ready,
    input logic [FAB_DAT_W-1:0] fab_dat_out_msg,

    input logic                 fab_fwd_in_valid,
    input logic                 fab_fwd_in_ready,
    input logic [FAB_MSG_W-1:0] fab_fwd_in_msg,
    input logic                 fab_rsp_in_valid,
    input logic                 fab_rsp_in_ready,
    input logic [FAB_MSG_W-1:0] fab_rsp_in_msg,
    input logic                 fab_dat_in_valid,
    input logic                 fab_dat_in_ready,
    input logic [FAB_DAT_W-1:0] fab_dat_in_msg,

    // register port and interrupt are taken only so that .* connects
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic                  irq
    /* verilator lint_on UNUSEDSIGNAL */
);

  import "DPI-C" function void bd_tlm_init(
    input int reduced_build,
    input int hdr_w,
    input int msg_w,
    input int dat_w
  );
  import "DPI-C" function void bd_tlm_tick(
    input longint cycle,
    input int rst,
    input int por,
    input int cid
  );
  import "DPI-C" function void bd_tlm_core_req(
    input longint cycle,
    input int core,
    input int op,
    input int id,
    input longint addr
  );
  import "DPI-C" function void bd_tlm_core_rsp(
    input longint cycle,
    input int core,
    input int op,
    input int id,
    input longint addr,
    input int beat,
    input bit [BEAT_W-1:0] data,
    input int poison
  );
  import "DPI-C" function void bd_tlm_core_snp(
    input longint cycle,
    input int core,
    input int op,
    input longint addr,
    input int tag
  );
  import "DPI-C" function void bd_tlm_core_srsp(
    input longint cycle,
    input int core,
    input int op,
    input int id,
    input int tag,
    input longint addr,
    input int beat,
    input bit [BEAT_W-1:0] data,
    input int poison
  );
  import "DPI-C" function void bd_tlm_fab_out(
    input longint cycle,
    input longint offered,
    input int vnet,
    input bit [FAB_HDR_W-1:0] hdr,
    input bit [LINE_W-1:0] data,
    input int poison,
    input int crc
  );
  import "DPI-C" function void bd_tlm_fab_in(
    input longint cycle,
    input int vnet,
    input bit [FAB_HDR_W-1:0] hdr,
    input bit [LINE_W-1:0] data,
    input int poison,
    input int crc
  );
  import "DPI-C" function string bd_tlm_error();
  import "DPI-C" function int bd_tlm_expect();
  import "DPI-C" function void bd_tlm_report(
    input longint cycle,
    input string  chan,
    input string  text
  );
  import "DPI-C" function void bd_tlm_summary();
  import "DPI-C" function void bd_tlm_set_trace(input int on);

  localparam int RSP_PAYLOAD_W = 3 + TXN_ID_W + PA_W + 1 + BEAT_W + 1;
  localparam int SNP_PAYLOAD_W = 1 + PA_W + SNP_TAG_W;

  longint cycle;
  logic [NUM_CORES-1:0] rsp_wait, snp_wait;
  logic [NUM_CORES-1:0][RSP_PAYLOAD_W-1:0] rsp_last;
  logic [NUM_CORES-1:0][SNP_PAYLOAD_W-1:0] snp_last;
  logic req_wait, rsp_out_wait, dat_out_wait;
  logic [FAB_MSG_W-1:0] req_last, rsp_out_last;
  logic [FAB_DAT_W-1:0] dat_out_last;
  logic live;
  longint req_offered, rsp_offered, dat_offered;

  initial begin
    cycle = 0;
    live = 1'b0;
    req_offered = 0;
    rsp_offered = 0;
    dat_offered = 0;
    rsp_wait = '0;
    snp_wait = '0;
    req_wait = 1'b0;
    rsp_out_wait = 1'b0;
    dat_out_wait = 1'b0;
`ifdef BD_REDUCED
    bd_tlm_init(1, FAB_HDR_W, FAB_MSG_W, FAB_DAT_W);
`else
    bd_tlm_init(0, FAB_HDR_W, FAB_MSG_W, FAB_DAT_W);
`endif
    if ($test$plusargs("tlm_trace")) bd_tlm_set_trace(1);
  end

  final bd_tlm_summary();

  function automatic void fab_out(input longint offered, input int vnet, input fab_hdr_t hdr,
                                  input line_t data, input logic poison,
                                  input logic [CRC_W-1:0] crc);
    bd_tlm_fab_out(cycle, offered, vnet, hdr, data, int'(poison), int'(crc));
  endfunction

  function automatic void fab_in(input int vnet, input fab_hdr_t hdr, input line_t data,
                                 input logic poison, input logic [CRC_W-1:0] crc);
    bd_tlm_fab_in(cycle, vnet, hdr, data, int'(poison), int'(crc));
  endfunction

  function automatic void held(input string chan, input logic waiting, input logic valid,
                               input logic same);
    if (waiting && !(valid && same))
      bd_tlm_report(
          cycle, chan,
          "expected valid and payload held until ready; seen valid dropped or payload changed");
  endfunction

  // sender rules of the block's outputs
  task automatic sender_rules();
    if (rst_n !== 1'b1) begin
      rsp_wait <= '0;
      snp_wait <= '0;
      req_wait <= 1'b0;
      rsp_out_wait <= 1'b0;
      dat_out_wait <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        logic [RSP_PAYLOAD_W-1:0] rsp_now;
        logic [SNP_PAYLOAD_W-1:0] snp_now;
        rsp_now = {
          core_rsp_op[c],
          core_rsp_id[c],
          core_rsp_addr[c],
          core_rsp_beat[c],
          core_rsp_data[c],
          core_rsp_poison[c]
        };
        snp_now = {core_snp_op[c], core_snp_addr[c], core_snp_tag[c]};
        held($sformatf("core %0d RSP", c), rsp_wait[c], core_rsp_valid[c], rsp_now === rsp_last[c]);
        held($sformatf("core %0d SNP", c), snp_wait[c], core_snp_valid[c], snp_now === snp_last[c]);
        rsp_wait[c] <= core_rsp_valid[c] && !core_rsp_ready[c];
        snp_wait[c] <= core_snp_valid[c] && !core_snp_ready[c];
        rsp_last[c] <= rsp_now;
        snp_last[c] <= snp_now;
      end
      held("fabric REQ out", req_wait, fab_req_out_valid, fab_req_out_msg === req_last);
      held("fabric RSP out", rsp_out_wait, fab_rsp_out_valid, fab_rsp_out_msg === rsp_out_last);
      held("fabric DAT out", dat_out_wait, fab_dat_out_valid, fab_dat_out_msg === dat_out_last);
      req_wait <= fab_req_out_valid && !fab_req_out_ready;
      rsp_out_wait <= fab_rsp_out_valid && !fab_rsp_out_ready;
      dat_out_wait <= fab_dat_out_valid && !fab_dat_out_ready;
      req_last <= fab_req_out_msg;
      rsp_out_last <= fab_rsp_out_msg;
      dat_out_last <= fab_dat_out_msg;

      if ($isunknown(
              {core_rsp_valid, core_snp_valid, fab_req_out_valid, fab_rsp_out_valid, fab_dat_out_valid}
          ) || $isunknown(
              {core_req_ready, core_srsp_ready, fab_fwd_in_ready, fab_rsp_in_ready, fab_dat_in_ready}
          ))
        bd_tlm_report(cycle, "ports", "expected known valid and ready outputs; seen X or Z");
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_rsp_valid[c] === 1'b1 && $isunknown(
                {core_rsp_op[c], core_rsp_id[c], core_rsp_addr[c], core_rsp_beat[c], core_rsp_poison[c]}
            ))
          bd_tlm_report(cycle, $sformatf("core %0d RSP", c),
                        "expected a known payload; seen X or Z");
        if (core_snp_valid[c] === 1'b1 && $isunknown(
                {core_snp_op[c], core_snp_addr[c], core_snp_tag[c]}
            ))
          bd_tlm_report(cycle, $sformatf("core %0d SNP", c),
                        "expected a known payload; seen X or Z");
      end
      if (fab_req_out_valid === 1'b1 && $isunknown(fab_req_out_msg))
        bd_tlm_report(cycle, "fabric REQ out", "expected a known message; seen X or Z");
      if (fab_rsp_out_valid === 1'b1 && $isunknown(fab_rsp_out_msg))
        bd_tlm_report(cycle, "fabric RSP out", "expected a known message; seen X or Z");
      if (fab_dat_out_valid === 1'b1 && $isunknown(fab_dat_out_msg))
        bd_tlm_report(cycle, "fabric DAT out", "expected a known message; seen X or Z");
    end
  endtask

  // every transfer, the block's outputs before its inputs of the same cycle
  always @(posedge clk) begin
    string text;
    cycle = cycle + 1;

    // first cycle of each outbound offer
    if (fab_req_out_valid === 1'b1 && !req_wait) req_offered = cycle;
    if (fab_rsp_out_valid === 1'b1 && !rsp_out_wait) rsp_offered = cycle;
    if (fab_dat_out_valid === 1'b1 && !dat_out_wait) dat_offered = cycle;
    sender_rules();
    if (rst_n === 1'b0 || rst_n === 1'b1) live = 1'b1;
    if (live) begin
      bd_tlm_tick(cycle, int'(rst_n === 1'b1), int'(por_n === 1'b1), int'(cluster_id));

      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_rsp_valid[c] === 1'b1 && core_rsp_ready[c] === 1'b1)
          bd_tlm_core_rsp(cycle, c, int'(core_rsp_op[c]), int'(core_rsp_id[c]),
                          longint'(core_rsp_addr[c]), int'(core_rsp_beat[c]), core_rsp_data[c],
                          int'(core_rsp_poison[c]));
        if (core_snp_valid[c] === 1'b1 && core_snp_ready[c] === 1'b1)
          bd_tlm_core_snp(cycle, c, int'(core_snp_op[c]), longint'(core_snp_addr[c]),
                          int'(core_snp_tag[c]));
      end
      if (fab_dat_out_valid === 1'b1 && fab_dat_out_ready === 1'b1) begin
        fab_dat_t msg;
        msg = fab_dat_out_msg;
        fab_out(dat_offered, int'(VNET_DAT), msg.hdr, msg.data, msg.poison, msg.crc);
      end
      if (fab_rsp_out_valid === 1'b1 && fab_rsp_out_ready === 1'b1) begin
        fab_msg_t msg;
        msg = fab_rsp_out_msg;
        fab_out(rsp_offered, int'(VNET_RSP), msg.hdr, '0, 1'b0, msg.crc);
      end
      if (fab_req_out_valid === 1'b1 && fab_req_out_ready === 1'b1) begin
        fab_msg_t msg;
        msg = fab_req_out_msg;
        fab_out(req_offered, int'(VNET_REQ), msg.hdr, '0, 1'b0, msg.crc);
      end

      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_req_valid[c] === 1'b1 && core_req_ready[c] === 1'b1)
          bd_tlm_core_req(cycle, c, int'(core_req_op[c]), int'(core_req_id[c]),
                          longint'(core_req_addr[c]));
        if (core_srsp_valid[c] === 1'b1 && core_srsp_ready[c] === 1'b1)
          bd_tlm_core_srsp(cycle, c, int'(core_srsp_op[c]), int'(core_srsp_id[c]),
                           int'(core_srsp_tag[c]), longint'(core_srsp_addr[c]),
                           int'(core_srsp_beat[c]), core_srsp_data[c], int'(core_srsp_poison[c]));
      end
      if (fab_fwd_in_valid === 1'b1 && fab_fwd_in_ready === 1'b1) begin
        fab_msg_t msg;
        msg = fab_fwd_in_msg;
        fab_in(int'(VNET_FWD), msg.hdr, '0, 1'b0, msg.crc);
      end
      if (fab_rsp_in_valid === 1'b1 && fab_rsp_in_ready === 1'b1) begin
        fab_msg_t msg;
        msg = fab_rsp_in_msg;
        fab_in(int'(VNET_RSP), msg.hdr, '0, 1'b0, msg.crc);
      end
      if (fab_dat_in_valid === 1'b1 && fab_dat_in_ready === 1'b1) begin
        fab_dat_t msg;
        msg = fab_dat_in_msg;
        fab_in(int'(VNET_DAT), msg.hdr, msg.data, msg.poison, msg.crc);
      end
    end

    text = bd_tlm_error();
    while (text != "") begin
      if (bd_tlm_expect() != 0) $display("tlm: flagged as expected: %s", text);
      else $error("tlm: %s", text);
      text = bd_tlm_error();
    end
  end

endmodule
