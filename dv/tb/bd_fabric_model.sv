module bd_fabric_model
  import bd_pkg::*;
  import bd_tb_pkg::*;
(
    input logic clk,
    input logic por_n,
    input logic rst_n,

    input  logic                 fab_req_out_valid,
    output logic                 fab_req_out_ready,
    input  logic [FAB_MSG_W-1:0] fab_req_out_msg,
    input  logic                 fab_rsp_out_valid,
    output logic                 fab_rsp_out_ready,
    input  logic [FAB_MSG_W-1:0] fab_rsp_out_msg,
    input  logic                 fab_dat_out_valid,
    output logic                 fab_dat_out_ready,
    input  logic [FAB_DAT_W-1:0] fab_dat_out_msg,

    output logic                 fab_fwd_in_valid,
    input  logic                 fab_fwd_in_ready,
    output logic [FAB_MSG_W-1:0] fab_fwd_in_msg,
    output logic                 fab_rsp_in_valid,
    input  logic                 fab_rsp_in_ready,
    output logic [FAB_MSG_W-1:0] fab_rsp_in_msg,
    output logic                 fab_dat_in_valid,
    input  logic                 fab_dat_in_ready,
    output logic [FAB_DAT_W-1:0] fab_dat_in_msg
);

  tb_msg_t shown[NUM_VNETS];
  bit showing[NUM_VNETS];
  bit out_stalled[NUM_VNETS];
  bit dat_fresh;
  longint unsigned gets_taken[logic [REQ_TAG_W-1:0]];
  int stretch_left[NUM_VNETS];

  // requests of the DUT awaiting an answer, and grants awaiting their Unblock
  typedef struct {
    msg_type_e msg_type;
    line_addr_t addr;
  } asked_t;

  typedef struct {
    req_tag_t tag;
    longint unsigned taken;
  } granted_t;

  asked_t asked[logic [REQ_TAG_W-1:0]];
  granted_t unblock_owed[line_addr_t];
  line_addr_t unblocked[$];

  function automatic tb_msg_t from_port(vnet_e vnet, logic [FAB_DAT_W-1:0] bits);
    /*verilator no_inline_task*/
    tb_msg_t  msg;
    fab_msg_t narrow;
    fab_dat_t wide;
    msg.vnet  = vnet;
    msg.due   = 0;
    msg.fault = 0;
    if (vnet == VNET_DAT) begin
      wide = bits;
      msg.hdr = wide.hdr;
      msg.data = wide.data;
      msg.poison = wide.poison;
      msg.crc = wide.crc;
    end else begin
      narrow = bits[FAB_MSG_W-1:0];
      msg.hdr = narrow.hdr;
      msg.data = '0;
      msg.poison = 0;
      msg.crc = narrow.crc;
    end
    return msg;
  endfunction

  // Once a grant is taken, nothing about its line may leave before its Unblock, nor in the
  // same cycle, so an Unblock counts only after every port of its cycle is checked.
  function automatic void unblock_order(tb_msg_t msg);
    line_addr_t addr;
    addr = msg.hdr.addr;
    if (msg.hdr.msg_type == MSG_CLRESET) return;
    if (msg.vnet == VNET_REQ) asked[msg.hdr.tag] = '{msg.hdr.msg_type, addr};
    if (msg.hdr.msg_type == MSG_UNBLOCK) asked.delete(msg.hdr.tag);
    if (!unblock_owed.exists(addr)) return;
    if (msg.hdr.msg_type == MSG_UNBLOCK && msg.hdr.tag == unblock_owed[addr].tag) begin
      unblocked.push_back(addr);
      return;
    end
    fail("fabric", $sformatf("%s sent while the Unblock for the grant taken at cycle %0d waits",
                             msg_text(msg), unblock_owed[addr].taken));
  endfunction

  // a grant the DUT's checks let through: a good copy that answers a request still open
  function automatic void grant_taken(tb_msg_t msg);
    asked_t request;
    bit grant;
    if (msg.crc != msg_crc(msg) || msg.vnet != msg_vnet(msg.hdr.msg_type) ||
        int'(msg.hdr.dst) != DUT_NODE || !asked.exists(msg.hdr.tag))
      return;
    request = asked[msg.hdr.tag];
    if (request.addr != msg.hdr.addr) return;
    case (msg.hdr.msg_type)
      MSG_NACK: begin
        if (msg.hdr.src != HOME_NODE) return;
        grant = 0;
      end
      MSG_GRANTX: begin
        if (request.msg_type != MSG_UPG || msg.hdr.src != HOME_NODE) return;
        grant = 1;
      end
      MSG_DATA: begin
        if (int'(msg.hdr.src) == DUT_NODE || msg.hdr.grant == GRANT_NONE) return;
        if (msg.hdr.grant == GRANT_S && request.msg_type != MSG_GETS) return;
        if (msg.hdr.grant == GRANT_M && request.msg_type == MSG_GETS) return;
        grant = 1;
      end
      default: return;
    endcase
    asked.delete(msg.hdr.tag);
    if (grant) unblock_owed[msg.hdr.addr] = '{msg.hdr.tag, cycle};
  endfunction

  function automatic void take_from_dut(vnet_e vnet, logic [FAB_DAT_W-1:0] bits);
    tb_msg_t msg;
    msg = from_port(vnet, bits);
    if (!check_dut_msg(msg)) return;
    unblock_order(msg);
    dut_sent.push_back(msg);
    dut_sent_cycle.push_back(cycle);
    if (timing_on && msg.hdr.msg_type == MSG_GETS) begin
      gets_taken[msg.hdr.tag] = cycle;
      if (core_req_taken.exists(msg.hdr.addr))
        note_split(SPLIT_REQ, longint'(cycle - core_req_taken[msg.hdr.addr]));
    end

    // the cluster holds a line alone when it sends it, so the data must be the latest
    if (msg.vnet == VNET_DAT && msg.poison) begin
      dut_poisoned_lines++;
      poison_check(msg.hdr.addr, msg.data, '1, "dut out");
    end else if (msg.vnet == VNET_DAT) shadow_check(msg.hdr.addr, msg.data, "dut out");
    if (msg.hdr.msg_type == MSG_CLRESET) begin
      dut_epoch = msg.hdr.dst_epoch;
      dut_registered = 1;
    end
    fabric_send(msg);
  endfunction

  // ready toward the DUT: REQ may wait long, RSP and DAT only for a cycle
  function automatic bit out_ready(vnet_e vnet);
    if (out_hold[vnet]) return 0;
    if (out_stretch_pct > 0) begin
      if (stretch_left[vnet] > 0) begin
        stretch_left[vnet]--;
        return 0;
      end
      if (chance(out_stretch_pct)) begin
        stretch_left[vnet] = rnd(out_stretch_max);
        return 0;
      end
    end
    if (vnet == VNET_REQ) return !chance(out_stall_pct);
    if (out_stalled[vnet]) begin
      out_stalled[vnet] = 0;
      return 1;
    end
    out_stalled[vnet] = chance(out_stall_pct / 2);
    return !out_stalled[vnet];
  endfunction

  function automatic void delivered(vnet_e vnet);
    grant_taken(shown[vnet]);
    if (shown[vnet].fault != 0) faults_delivered++;
    else if (shown[vnet].hdr.msg_type == MSG_CLRESETACK) begin
      cluster_acks++;
      if (shown[vnet].hdr.dst_epoch == dut_epoch && !cluster_acked) begin
        cluster_acked = 1;
        cluster_ack_cycle = cycle;
      end
    end
    dut_received.push_back(shown[vnet]);
    dut_received_cycle.push_back(cycle);
    showing[vnet] = 0;
  endfunction

  function automatic void pick(vnet_e vnet);
    tb_msg_t msg;
    if (showing[vnet] || chance(in_gap_pct)) return;
    if (fabric_take(DUT_NODE, vnet, msg)) begin
      shown[vnet]   = msg;
      showing[vnet] = 1;
      if (vnet == VNET_DAT) dat_fresh = 1;
    end
  endfunction

  // A Data picked after its due cycle waited behind an earlier DAT that the block had not
  // taken, so its round trip includes the block's own stall.
  function automatic void dat_presented(tb_msg_t msg);
    longint trip;
    if (msg.hdr.msg_type != MSG_DATA || msg.hdr.src != HOME_NODE || msg.fault != 0) return;
    dat_shown[msg.hdr.addr] = cycle;
    if (!gets_taken.exists(msg.hdr.tag)) return;
    trip = longint'(cycle - gets_taken[msg.hdr.tag]);
    gets_taken.delete(msg.hdr.tag);
    note_split(SPLIT_TRIP, trip);
    if (cycle - 1 > msg.due) trips_held++;
    else if (round_trip > 0 && fabric_jitter == 0 && trip != longint'(round_trip)) begin
      trips_off++;
      if (trips_off <= 4)
        fail("fabric", $sformatf("round trip %0d cycles, configured %0d: %s", trip, round_trip,
                                 msg_text(msg)));
    end
  endfunction

  always @(posedge clk) begin
    if (!por_n) begin
      for (int v = 0; v < NUM_VNETS; v++) begin
        showing[v] = 0;
        out_stalled[v] = 0;
        stretch_left[v] = 0;
        for (int n = 0; n < NUM_NODES; n++) bag[n][v].delete();
      end
      dut_history.delete();
      gets_taken.delete();
      asked.delete();
      unblock_owed.delete();
      unblocked.delete();
      dat_fresh = 0;
      fab_req_out_ready <= 1'b0;
      fab_rsp_out_ready <= 1'b0;
      fab_dat_out_ready <= 1'b0;
      fab_fwd_in_valid  <= 1'b0;
      fab_rsp_in_valid  <= 1'b0;
      fab_dat_in_valid  <= 1'b0;
    end else begin
      if (!rst_n) begin
        asked.delete();
        unblock_owed.delete();
        unblocked.delete();
      end
      if (fab_dat_in_valid && dat_fresh) begin
        dat_fresh = 0;
        if (timing_on) dat_presented(shown[VNET_DAT]);
      end

      // from the DUT
      if (fab_req_out_valid && fab_req_out_ready)
        take_from_dut(VNET_REQ, FAB_DAT_W'(fab_req_out_msg));
      if (fab_rsp_out_valid && fab_rsp_out_ready)
        take_from_dut(VNET_RSP, FAB_DAT_W'(fab_rsp_out_msg));
      if (fab_dat_out_valid && fab_dat_out_ready) take_from_dut(VNET_DAT, fab_dat_out_msg);
      while (unblocked.size() > 0) unblock_owed.delete(unblocked.pop_front());
      fab_req_out_ready <= out_ready(VNET_REQ);
      fab_rsp_out_ready <= out_ready(VNET_RSP);
      fab_dat_out_ready <= out_ready(VNET_DAT);

      // to the DUT
      if (fab_fwd_in_valid && fab_fwd_in_ready) delivered(VNET_FWD);
      if (fab_rsp_in_valid && fab_rsp_in_ready) delivered(VNET_RSP);
      if (fab_dat_in_valid && fab_dat_in_ready) delivered(VNET_DAT);
      pick(VNET_FWD);
      pick(VNET_RSP);
      pick(VNET_DAT);
      fab_fwd_in_valid <= showing[VNET_FWD];
      fab_fwd_in_msg <= {shown[VNET_FWD].hdr, shown[VNET_FWD].crc};
      fab_rsp_in_valid <= showing[VNET_RSP];
      fab_rsp_in_msg <= {shown[VNET_RSP].hdr, shown[VNET_RSP].crc};
      fab_dat_in_valid <= showing[VNET_DAT];
      fab_dat_in_msg <= {
        shown[VNET_DAT].hdr, shown[VNET_DAT].data, shown[VNET_DAT].poison, shown[VNET_DAT].crc
      };
    end
  end

endmodule
