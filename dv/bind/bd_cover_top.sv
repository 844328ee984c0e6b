// cover points of the cluster seen at its ports and unit interfaces
module bd_cover_top
  import bd_pkg::*;
#(
    parameter int NUM_RSP_WRITERS = NUM_BANKS + 1
) (
    input logic clk,
    input logic rst_n,
    input logic apb_rst_n,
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

    input logic [NUM_CORES-1:0]                core_snp_valid,
    input logic [NUM_CORES-1:0]                core_snp_ready,
    input logic [NUM_CORES-1:0]                core_snp_op,
    input logic [NUM_CORES-1:0][     PA_W-1:0] core_snp_addr,
    input logic [NUM_CORES-1:0][SNP_TAG_W-1:0] core_snp_tag,

    input logic [NUM_CORES-1:0]           core_srsp_valid,
    input logic [NUM_CORES-1:0]           core_srsp_ready,
    input logic [NUM_CORES-1:0][     1:0] core_srsp_op,
    input logic [NUM_CORES-1:0][PA_W-1:0] core_srsp_addr,
    input logic [NUM_CORES-1:0]           core_srsp_beat,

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

    input epoch_t epoch,
    input logic [7:0] backoff_base,
    input logic [ATTEMPT_W-1:0] esc_threshold,
    input logic [NUM_TRK-1:0] trk_busy,
    input logic [NUM_FWD-1:0] fwd_wake,
    input logic [NUM_RSP_WRITERS-1:0] rsv_valid,
    input logic [NUM_RSP_WRITERS-1:0] rsv_grant,
    input logic [NUM_BANKS-1:0] lookup_valid,
    input logic [NUM_BANKS-1:0][NUM_WAYS-1:0] lookup_locked_ways
);

  typedef logic [CORE_W+LINE_ADDR_W-1:0] core_line_t;

  typedef struct {
    msg_type_e  msg_type;
    line_addr_t addr;
  } forward_t;


  localparam int NUM_PHASES = 6;
  localparam int PHASE_REQUEST = 0;
  localparam int PHASE_HOME = 1;
  localparam int PHASE_UNBLOCK = 2;
  localparam int PHASE_SNOOP = 3;
  localparam int PHASE_FORWARD = 4;
  localparam int PHASE_WRITEBACK = 5;

  // transactions open at the ports
  logic [NUM_TRK-1:0] request_open;
  core_req_op_e request_op[NUM_TRK];
  line_addr_t request_addr[NUM_TRK];
  int grantacks_open[core_line_t];
  bit writebacks_open[core_line_t];
  int snoops_open[core_line_t];
  req_tag_t home_tag[NUM_RAC];
  line_addr_t home_addr[NUM_RAC];
  logic [NUM_RAC-1:0] home_open;
  logic [NUM_RAC-1:0] unblock_open;
  logic [NUM_RAC-1:0] rac_busy;
  forward_t forwards[logic [SEQ_W-1:0]];
  int putm_open[line_addr_t];
  logic reset_ack_open;

  // events of this cycle, registered for the cover properties
  logic fwdgetx_dropped;
  logic fwd_meets_putm;
  logic victim_upgrade;
  logic nack_all_cores;
  logic nack_escalated;
  logic backoff_cap;
  logic srsp_after_wbdata;
  logic fwd_before_unblock;
  logic cluster_reset_ack;
  logic poison_putm;
  logic poison_shwb;
  logic poison_data_out;
  logic poison_data_in;
  logic req_while_grantack;
  logic fwd_meets_eviction;
  logic req_held_for_reset_ack;
  logic apb_reset_with_epoch;
  logic grantack_before_unblock;
  logic id_reuse_before_unblock;
  logic upg_sent_as_getx;
  logic inv_meets_putm;
  logic lookup_locked;
  logic [NUM_PHASES-1:0] phase_open;
  logic rst_n_q;
  logic apb_rst_n_q;
  logic por_n_q;

  // runs from a random initial state would report hits before the first power-on reset,
  // so this flag alone has an initial value and every point waits for it
  bit powered = 1'b0;

  always_comb begin
    lookup_locked = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++)
    if (lookup_valid[b] && lookup_locked_ways[b] != '0) lookup_locked = 1'b1;
  end

  node_t own_node;
  assign own_node = {1'b0, cluster_id};

  function automatic line_addr_t line_of(input logic [PA_W-1:0] pa);
    return pa[PA_W-1:LINE_OFFSET_W];
  endfunction

  function automatic core_line_t key(input int core, input line_addr_t addr);
    return {core_t'(core), addr};
  endfunction

  function automatic bit requested(input int core, input line_addr_t addr);
    for (int t = 0; t < NUM_TRK; t++)
    if (request_open[t] && request_addr[t] == addr && t / (1 << TXN_ID_W) == core) return 1;
    return 0;
  endfunction

  function automatic bit requested_by_other(input int core, input line_addr_t addr);
    for (int c = 0; c < NUM_CORES; c++) if (c != core && requested(c, addr)) return 1;
    return 0;
  endfunction

  function automatic bit forward_open(input line_addr_t addr);
    foreach (forwards[s]) if (forwards[s].addr == addr) return 1;
    return 0;
  endfunction

  function automatic bit unblock_pending(input line_addr_t addr);
    for (int e = 0; e < NUM_RAC; e++) if (unblock_open[e] && home_addr[e] == addr) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    fab_msg_t req_out, rsp_out, fwd_in, rsp_in;
    fab_dat_t dat_out, dat_in;
    bit fwd_in_ok, rsp_in_ok, dat_in_ok;
    bit hit_fwdgetx_dropped, hit_fwd_meets_putm, hit_victim_upgrade, hit_nack_all_cores;
    bit hit_nack_escalated, hit_backoff_cap, hit_srsp_after_wbdata, hit_fwd_before_unblock;
    bit hit_req_while_grantack, hit_fwd_meets_eviction, hit_grantack_before_unblock;
    bit hit_id_reuse, hit_upg_as_getx, hit_inv_meets_putm, hit_req_held;

    req_out = fab_msg_t'(fab_req_out_msg);
    rsp_out = fab_msg_t'(fab_rsp_out_msg);
    dat_out = fab_dat_t'(fab_dat_out_msg);
    fwd_in = fab_msg_t'(fab_fwd_in_msg);
    rsp_in = fab_msg_t'(fab_rsp_in_msg);
    dat_in = fab_dat_t'(fab_dat_in_msg);

    // only intact messages addressed to this cluster count
    fwd_in_ok = fab_fwd_in_valid && fab_fwd_in_ready && fwd_in.hdr.dst == own_node &&
        fwd_in.crc == crc_hdr(fwd_in.hdr);
    rsp_in_ok = fab_rsp_in_valid && fab_rsp_in_ready && rsp_in.hdr.dst == own_node &&
        rsp_in.crc == crc_hdr(rsp_in.hdr);
    dat_in_ok = fab_dat_in_valid && fab_dat_in_ready && dat_in.hdr.dst == own_node &&
        dat_in.crc == crc_dat(dat_in.hdr, dat_in.data, dat_in.poison);

    hit_fwdgetx_dropped = 0;
    hit_fwd_meets_putm = 0;
    hit_victim_upgrade = 0;
    hit_nack_all_cores = 0;
    hit_nack_escalated = 0;
    hit_backoff_cap = 0;
    hit_srsp_after_wbdata = 0;
    hit_fwd_before_unblock = 0;
    hit_req_while_grantack = 0;
    hit_fwd_meets_eviction = 0;
    hit_grantack_before_unblock = 0;
    hit_id_reuse = 0;
    hit_upg_as_getx = 0;
    hit_inv_meets_putm = 0;
    hit_req_held = 0;

    // core side
    for (int c = 0; c < NUM_CORES; c++) begin
      line_addr_t addr;
      int slot;

      if (core_req_valid[c]) begin
        addr = line_of(core_req_addr[c]);
        slot = c * (1 << TXN_ID_W) + int'(core_req_id[c]);
        if (reset_ack_open) hit_req_held = 1;
        if (!request_open[slot] && unblock_pending(
                request_addr[slot]
            ) && !grantacks_open.exists(
                key(c, request_addr[slot])
            ))
          hit_id_reuse = 1;
        if (core_req_ready[c]) begin
          foreach (grantacks_open[k])
          if (k[LINE_ADDR_W-1:0] == addr && k[CORE_W+LINE_ADDR_W-1-:CORE_W] != core_t'(c))
            hit_req_while_grantack = 1;
          request_open[slot] = 1'b1;
          request_op[slot]   = core_req_op_e'(core_req_op[c]);
          request_addr[slot] = addr;
        end
      end

      if (core_rsp_valid[c] && core_rsp_ready[c]) begin
        addr = line_of(core_rsp_addr[c]);
        slot = c * (1 << TXN_ID_W) + int'(core_rsp_id[c]);
        if (core_rsp_op[c] == RSP_WBACK) begin
          writebacks_open.delete(key(c, addr));
        end else if (core_rsp_op[c] == RSP_GRANTX || core_rsp_beat[c]) begin
          request_open[slot] = 1'b0;
          grantacks_open[key(c, addr)] = 1;
        end
      end

      if (core_snp_valid[c] && core_snp_ready[c] && !core_snp_tag[c][SNP_TAG_FWD_BIT]) begin
        addr = line_of(core_snp_addr[c]);
        if (core_snp_op[c] == SNP_INV && !requested_by_other(c, addr) && !forward_open(addr)) begin
          if (core_req_valid[c] && core_req_op[c] == REQ_UPG && line_of(core_req_addr[c]) == addr)
            hit_victim_upgrade = 1;
          for (int id = 0; id < (1 << TXN_ID_W); id++) begin
            slot = c * (1 << TXN_ID_W) + id;
            if (request_open[slot] && request_op[slot] == REQ_UPG && request_addr[slot] == addr)
              hit_victim_upgrade = 1;
          end
        end
        snoops_open[key(c, addr)] = 1;
      end

      if (core_srsp_valid[c] && core_srsp_ready[c]) begin
        addr = line_of(core_srsp_addr[c]);
        case (core_srsp_op[c])
          SRSP_WBDATA: if (core_srsp_beat[c]) writebacks_open[key(c, addr)] = 1;
          SRSP_GRANTACK: begin
            if (unblock_pending(addr)) hit_grantack_before_unblock = 1;
            grantacks_open.delete(key(c, addr));
          end
          default: begin
            if (writebacks_open.exists(key(c, addr))) hit_srsp_after_wbdata = 1;
            snoops_open.delete(key(c, addr));
          end
        endcase
      end
    end

    // requests to the home and their answers
    if (fab_req_out_valid && fab_req_out_ready) begin
      int entry;
      entry = int'(req_out.hdr.tag.entry);
      home_open[entry] <= 1'b1;
      rac_busy[entry]  <= 1'b1;
      home_tag[entry]  = req_out.hdr.tag;
      home_addr[entry] = req_out.hdr.addr;
      if (req_out.hdr.msg_type == MSG_GETX)
        for (int t = 0; t < NUM_TRK; t++)
        if (request_open[t] && request_op[t] == REQ_UPG && request_addr[t] == req_out.hdr.addr)
          hit_upg_as_getx = 1;
    end

    if (rsp_in_ok && rsp_in.hdr.msg_type == MSG_NACK && rsp_in.hdr.tag.cluster == cluster_id) begin
      int cores;
      cores = 0;
      for (int c = 0; c < NUM_CORES; c++) cores += int'(requested(c, rsp_in.hdr.addr));
      if (cores == NUM_CORES) hit_nack_all_cores = 1;
      if (rsp_in.hdr.tag.escalated) hit_nack_escalated = 1;
      else if (32'(rsp_in.hdr.tag.attempt) + 1 < 32'(esc_threshold) &&
               (32'(backoff_base) << rsp_in.hdr.tag.attempt) >= BACKOFF_CAP)
        hit_backoff_cap = 1;
    end

    if (rsp_in_ok && rsp_in.hdr.msg_type inside {MSG_NACK, MSG_GRANTX}) begin
      int entry;
      entry = int'(rsp_in.hdr.tag.entry);
      if (home_open[entry] && home_tag[entry] == rsp_in.hdr.tag) begin
        home_open[entry] <= 1'b0;
        if (rsp_in.hdr.msg_type == MSG_GRANTX) unblock_open[entry] <= 1'b1;
      end
    end

    if (dat_in_ok && dat_in.hdr.msg_type == MSG_DATA) begin
      int entry;
      entry = int'(dat_in.hdr.tag.entry);
      if (home_open[entry] && home_tag[entry] == dat_in.hdr.tag) begin
        home_open[entry] <= 1'b0;
        unblock_open[entry] <= 1'b1;
      end
    end

    if (fab_rsp_out_valid && fab_rsp_out_ready) begin
      case (rsp_out.hdr.msg_type)
        MSG_UNBLOCK: begin
          unblock_open[rsp_out.hdr.tag.entry] <= 1'b0;
          rac_busy[rsp_out.hdr.tag.entry] <= 1'b0;
        end
        MSG_CLRESET: reset_ack_open <= 1'b1;
        MSG_NACKSD, MSG_FWDACK, MSG_SHACK, MSG_INVACK: begin
          if (rsp_out.hdr.msg_type == MSG_NACKSD && forwards.exists(
                  rsp_out.hdr.seq
              ) && forwards[rsp_out.hdr.seq].msg_type == MSG_FWDGETX)
            hit_fwdgetx_dropped = 1;
          forwards.delete(rsp_out.hdr.seq);
        end
        default: ;
      endcase
    end

    if (rsp_in_ok && rsp_in.hdr.msg_type == MSG_CLRESETACK) reset_ack_open <= 1'b0;

    // write-backs and forwards
    if (fab_dat_out_valid && fab_dat_out_ready) begin
      if (dat_out.hdr.msg_type == MSG_PUTM) putm_open[dat_out.hdr.addr] = 1;
      if (dat_out.hdr.msg_type == MSG_SHWB) forwards.delete(dat_out.hdr.seq);
    end

    if (rsp_in_ok && rsp_in.hdr.msg_type == MSG_WBACK) putm_open.delete(rsp_in.hdr.addr);

    if (fwd_in_ok && fwd_in.hdr.msg_type inside {MSG_FWDGETS, MSG_FWDGETX, MSG_INV}) begin
      line_addr_t addr;
      addr = fwd_in.hdr.addr;
      if (putm_open.exists(addr)) begin
        if (fwd_in.hdr.msg_type == MSG_INV) hit_inv_meets_putm = 1;
        else hit_fwd_meets_putm = 1;
      end
      if (unblock_pending(addr)) hit_fwd_before_unblock = 1;
      if (fwd_in.hdr.msg_type != MSG_INV)
        foreach (snoops_open[k])
        if (k[LINE_ADDR_W-1:0] == addr && !requested_by_other(NUM_CORES, addr))
          hit_fwd_meets_eviction = 1;
      forwards[fwd_in.hdr.seq] = '{fwd_in.hdr.msg_type, addr};
    end

    fwdgetx_dropped <= powered && hit_fwdgetx_dropped;
    fwd_meets_putm <= powered && hit_fwd_meets_putm;
    victim_upgrade <= powered && hit_victim_upgrade;
    nack_all_cores <= powered && hit_nack_all_cores;
    nack_escalated <= powered && hit_nack_escalated;
    backoff_cap <= powered && hit_backoff_cap;
    srsp_after_wbdata <= powered && hit_srsp_after_wbdata;
    fwd_before_unblock <= powered && hit_fwd_before_unblock;
    cluster_reset_ack <= powered && (rsp_in_ok && rsp_in.hdr.msg_type == MSG_CLRESETACK);
    poison_putm <= powered && (fab_dat_out_valid && fab_dat_out_ready && dat_out.poison &&
        dat_out.hdr.msg_type == MSG_PUTM);
    poison_shwb <= powered && (fab_dat_out_valid && fab_dat_out_ready && dat_out.poison &&
        dat_out.hdr.msg_type == MSG_SHWB);
    poison_data_out <= powered && (fab_dat_out_valid && fab_dat_out_ready && dat_out.poison &&
        dat_out.hdr.msg_type == MSG_DATA);
    poison_data_in <= powered && (dat_in_ok && dat_in.poison && dat_in.hdr.msg_type == MSG_DATA);
    req_while_grantack <= powered && hit_req_while_grantack;
    fwd_meets_eviction <= powered && hit_fwd_meets_eviction;
    req_held_for_reset_ack <= powered && hit_req_held;
    grantack_before_unblock <= powered && hit_grantack_before_unblock;
    id_reuse_before_unblock <= powered && hit_id_reuse;
    upg_sent_as_getx <= powered && hit_upg_as_getx;
    inv_meets_putm <= powered && hit_inv_meets_putm;

    // phases open when a reset arrives
    phase_open[PHASE_REQUEST] <= request_open != '0;
    phase_open[PHASE_HOME] <= home_open != '0;
    phase_open[PHASE_UNBLOCK] <= unblock_open != '0;
    phase_open[PHASE_SNOOP] <= snoops_open.num() != 0;
    phase_open[PHASE_FORWARD] <= forwards.num() != 0;
    phase_open[PHASE_WRITEBACK] <= putm_open.num() != 0 || writebacks_open.num() != 0;
    rst_n_q <= rst_n;
    apb_rst_n_q <= apb_rst_n;
    por_n_q <= por_n;
    if (!por_n) powered <= 1'b1;

    // a cache reset ends every transaction of the cluster, and the L1s are emptied with it
    if (!rst_n) begin
      request_open = '0;
      grantacks_open.delete();
      writebacks_open.delete();
      snoops_open.delete();
      forwards.delete();
      putm_open.delete();
      home_open <= '0;
      unblock_open <= '0;
      rac_busy <= '0;
      if (!por_n) reset_ack_open <= 1'b0;
    end
  end

  // corner cases of the requirements
  c_fwdgetx_dropped_line :
  cover property (@(posedge clk) powered && fwdgetx_dropped);
  c_fwd_meets_putm :
  cover property (@(posedge clk) powered && fwd_meets_putm);
  c_victim_pending_upgrade :
  cover property (@(posedge clk) powered && victim_upgrade);
  c_nack_all_cores :
  cover property (@(posedge clk) powered && nack_all_cores);

  // retry and resources
  c_nack_escalated :
  cover property (@(posedge clk) powered && nack_escalated);
  c_backoff_cap :
  cover property (@(posedge clk) powered && backoff_cap);
  c_trackers_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) powered && &trk_busy);
  c_rac_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) powered && &rac_busy);
  c_rsp_lines_full :
  cover property (@(posedge clk) disable iff (!rst_n) powered && |(rsv_valid & ~rsv_grant));

  // design review cases
  c_srsp_after_wbdata :
  cover property (@(posedge clk) powered && srsp_after_wbdata);
  c_fwd_before_unblock :
  cover property (@(posedge clk) powered && fwd_before_unblock);
  c_cluster_reset_ack :
  cover property (@(posedge clk) powered && cluster_reset_ack);
  c_poison_putm :
  cover property (@(posedge clk) powered && poison_putm);
  c_poison_shwb :
  cover property (@(posedge clk) powered && poison_shwb);
  c_poison_data_out :
  cover property (@(posedge clk) powered && poison_data_out);
  c_poison_data_in :
  cover property (@(posedge clk) powered && poison_data_in);
  c_req_while_grantack :
  cover property (@(posedge clk) powered && req_while_grantack);
  c_fwd_meets_eviction :
  cover property (@(posedge clk) powered && fwd_meets_eviction);
  c_req_held_for_reset_ack :
  cover property (@(posedge clk) powered && req_held_for_reset_ack);
  c_grantack_before_unblock :
  cover property (@(posedge clk) powered && grantack_before_unblock);
  c_id_reuse_before_unblock :
  cover property (@(posedge clk) powered && id_reuse_before_unblock);
  c_upg_sent_as_getx :
  cover property (@(posedge clk) powered && upg_sent_as_getx);
  c_inv_meets_putm :
  cover property (@(posedge clk) powered && inv_meets_putm);
  c_fwd_wake :
  cover property (@(posedge clk) disable iff (!rst_n) powered && |fwd_wake);
  c_lookup_locked_ways :
  cover property (@(posedge clk) disable iff (!rst_n) powered && lookup_locked);
  c_apb_reset_with_epoch :
  cover property (@(posedge clk) powered && apb_rst_n_q && !apb_rst_n && epoch != '0);

  // each reset in each phase
  c_cache_reset_request :
  cover property (@(posedge clk) powered && rst_n_q && !rst_n && phase_open[PHASE_REQUEST]);
  c_cache_reset_home :
  cover property (@(posedge clk) powered && rst_n_q && !rst_n && phase_open[PHASE_HOME]);
  c_cache_reset_unblock :
  cover property (@(posedge clk) powered && rst_n_q && !rst_n && phase_open[PHASE_UNBLOCK]);
  c_cache_reset_snoop :
  cover property (@(posedge clk) powered && rst_n_q && !rst_n && phase_open[PHASE_SNOOP]);
  c_cache_reset_forward :
  cover property (@(posedge clk) powered && rst_n_q && !rst_n && phase_open[PHASE_FORWARD]);
  c_cache_reset_writeback :
  cover property (@(posedge clk) powered && rst_n_q && !rst_n && phase_open[PHASE_WRITEBACK]);
  c_apb_reset_request :
  cover property (@(posedge clk) powered && apb_rst_n_q && !apb_rst_n && phase_open[PHASE_REQUEST]);
  c_apb_reset_home :
  cover property (@(posedge clk) powered && apb_rst_n_q && !apb_rst_n && phase_open[PHASE_HOME]);
  c_apb_reset_unblock :
  cover property (@(posedge clk) powered && apb_rst_n_q && !apb_rst_n && phase_open[PHASE_UNBLOCK]);
  c_apb_reset_snoop :
  cover property (@(posedge clk) powered && apb_rst_n_q && !apb_rst_n && phase_open[PHASE_SNOOP]);
  c_apb_reset_forward :
  cover property (@(posedge clk) powered && apb_rst_n_q && !apb_rst_n && phase_open[PHASE_FORWARD]);
  c_apb_reset_writeback :
  cover property (@(posedge clk) powered && apb_rst_n_q && !apb_rst_n && phase_open[PHASE_WRITEBACK]);
  c_power_reset_request :
  cover property (@(posedge clk) powered && por_n_q && !por_n && phase_open[PHASE_REQUEST]);
  c_power_reset_home :
  cover property (@(posedge clk) powered && por_n_q && !por_n && phase_open[PHASE_HOME]);
  c_power_reset_unblock :
  cover property (@(posedge clk) powered && por_n_q && !por_n && phase_open[PHASE_UNBLOCK]);
  c_power_reset_snoop :
  cover property (@(posedge clk) powered && por_n_q && !por_n && phase_open[PHASE_SNOOP]);
  c_power_reset_forward :
  cover property (@(posedge clk) powered && por_n_q && !por_n && phase_open[PHASE_FORWARD]);
  c_power_reset_writeback :
  cover property (@(posedge clk) powered && por_n_q && !por_n && phase_open[PHASE_WRITEBACK]);

endmodule

bind bd_l2 bd_cover_top u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .apb_rst_n(apb_rst_n),
    .por_n(por_n),
    .cluster_id(cluster_id),
    .core_req_valid(core_req_valid),
    .core_req_ready(core_req_ready),
    .core_req_op(core_req_op),
    .core_req_id(core_req_id),
    .core_req_addr(core_req_addr),
    .core_rsp_valid(core_rsp_valid),
    .core_rsp_ready(core_rsp_ready),
    .core_rsp_op(core_rsp_op),
    .core_rsp_id(core_rsp_id),
    .core_rsp_addr(core_rsp_addr),
    .core_rsp_beat(core_rsp_beat),
    .core_snp_valid(core_snp_valid),
    .core_snp_ready(core_snp_ready),
    .core_snp_op(core_snp_op),
    .core_snp_addr(core_snp_addr),
    .core_snp_tag(core_snp_tag),
    .core_srsp_valid(core_srsp_valid),
    .core_srsp_ready(core_srsp_ready),
    .core_srsp_op(core_srsp_op),
    .core_srsp_addr(core_srsp_addr),
    .core_srsp_beat(core_srsp_beat),
    .fab_req_out_valid(fab_req_out_valid),
    .fab_req_out_ready(fab_req_out_ready),
    .fab_req_out_msg(fab_req_out_msg),
    .fab_rsp_out_valid(fab_rsp_out_valid),
    .fab_rsp_out_ready(fab_rsp_out_ready),
    .fab_rsp_out_msg(fab_rsp_out_msg),
    .fab_dat_out_valid(fab_dat_out_valid),
    .fab_dat_out_ready(fab_dat_out_ready),
    .fab_dat_out_msg(fab_dat_out_msg),
    .fab_fwd_in_valid(fab_fwd_in_valid),
    .fab_fwd_in_ready(fab_fwd_in_ready),
    .fab_fwd_in_msg(fab_fwd_in_msg),
    .fab_rsp_in_valid(fab_rsp_in_valid),
    .fab_rsp_in_ready(fab_rsp_in_ready),
    .fab_rsp_in_msg(fab_rsp_in_msg),
    .fab_dat_in_valid(fab_dat_in_valid),
    .fab_dat_in_ready(fab_dat_in_ready),
    .fab_dat_in_msg(fab_dat_in_msg),
    .epoch(cfg.epoch),
    .backoff_base(cfg.backoff_base),
    .esc_threshold(cfg.esc_threshold),
    .trk_busy(trk_alloc.busy),
    .fwd_wake(wake.fwd_wake),
    .rsv_valid({
      rsp_wr[4].rsv_valid,
      rsp_wr[3].rsv_valid,
      rsp_wr[2].rsv_valid,
      rsp_wr[1].rsv_valid,
      rsp_wr[0].rsv_valid
    }),
    .rsv_grant({
      rsp_wr[4].rsv_grant,
      rsp_wr[3].rsv_grant,
      rsp_wr[2].rsv_grant,
      rsp_wr[1].rsv_grant,
      rsp_wr[0].rsv_grant
    }),
    .lookup_valid({lookup[3].valid, lookup[2].valid, lookup[1].valid, lookup[0].valid}),
    .lookup_locked_ways({
      lookup[3].trk_locked_ways | lookup[3].fwd_locked_ways,
      lookup[2].trk_locked_ways | lookup[2].fwd_locked_ways,
      lookup[1].trk_locked_ways | lookup[1].fwd_locked_ways,
      lookup[0].trk_locked_ways | lookup[0].fwd_locked_ways
    })
);
