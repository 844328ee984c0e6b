module tb;
  import bd_pkg::*;
  import bd_unit_pkg::*;

  import "DPI-C" function void bd_tlm_set_expect(input int on);
  import "DPI-C" function int bd_tlm_violations();

  localparam cluster_t OWN = 3'd2;
  localparam node_t REQUESTER = 4'd5;
  localparam line_addr_t LA = 40'h00_0000_1000;
  localparam line_addr_t LB = 40'h00_0000_2004;
  localparam line_addr_t LC = 40'h00_0000_3008;

  logic clk;
  initial run_clock(clk);

  logic rst_n, apb_rst_n, por_n;
  logic [CLUSTER_W-1:0] cluster_id;
  logic [NUM_CORES-1:0] core_req_valid, core_req_ready;
  logic [NUM_CORES-1:0][1:0] core_req_op;
  logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_req_id;
  logic [NUM_CORES-1:0][PA_W-1:0] core_req_addr;
  logic [NUM_CORES-1:0] core_rsp_valid, core_rsp_ready;
  logic [NUM_CORES-1:0][2:0] core_rsp_op;
  logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_rsp_id;
  logic [NUM_CORES-1:0][PA_W-1:0] core_rsp_addr;
  logic [NUM_CORES-1:0] core_rsp_beat;
  logic [NUM_CORES-1:0][BEAT_W-1:0] core_rsp_data;
  logic [NUM_CORES-1:0] core_rsp_poison;
  logic [NUM_CORES-1:0] core_snp_valid, core_snp_ready;
  logic [NUM_CORES-1:0] core_snp_op;
  logic [NUM_CORES-1:0][PA_W-1:0] core_snp_addr;
  logic [NUM_CORES-1:0][SNP_TAG_W-1:0] core_snp_tag;
  logic [NUM_CORES-1:0] core_srsp_valid, core_srsp_ready;
  logic [NUM_CORES-1:0][1:0] core_srsp_op;
  logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_srsp_id;
  logic [NUM_CORES-1:0][SNP_TAG_W-1:0] core_srsp_tag;
  logic [NUM_CORES-1:0][PA_W-1:0] core_srsp_addr;
  logic [NUM_CORES-1:0] core_srsp_beat;
  logic [NUM_CORES-1:0][BEAT_W-1:0] core_srsp_data;
  logic [NUM_CORES-1:0] core_srsp_poison;
  logic fab_req_out_valid, fab_req_out_ready;
  logic [FAB_MSG_W-1:0] fab_req_out_msg;
  logic fab_rsp_out_valid, fab_rsp_out_ready;
  logic [FAB_MSG_W-1:0] fab_rsp_out_msg;
  logic fab_dat_out_valid, fab_dat_out_ready;
  logic [FAB_DAT_W-1:0] fab_dat_out_msg;
  logic fab_fwd_in_valid, fab_fwd_in_ready;
  logic [FAB_MSG_W-1:0] fab_fwd_in_msg;
  logic fab_rsp_in_valid, fab_rsp_in_ready;
  logic [FAB_MSG_W-1:0] fab_rsp_in_msg;
  logic fab_dat_in_valid, fab_dat_in_ready;
  logic [FAB_DAT_W-1:0] fab_dat_in_msg;
  logic apb_psel, apb_penable, apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata, apb_prdata;
  logic apb_pready, apb_pslverr, irq;

  bd_tlm_mon mon (.*);

  epoch_t epoch;
  int mark;

  // stimulus, changed only at the falling edge
  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic core_req(input int core, input core_req_op_e op, input int id,
                          input line_addr_t line);
    @(negedge clk);
    core_req_valid[core] = 1'b1;
    core_req_op[core] = op;
    core_req_id[core] = id[TXN_ID_W-1:0];
    core_req_addr[core] = {line, 6'h15};
    @(negedge clk);
    core_req_valid[core] = 1'b0;
  endtask

  task automatic l2_rsp(input int core, input core_rsp_op_e op, input int id,
                        input line_addr_t line, input line_t data, input logic poison = 1'b0,
                        input int beats = 2);
    for (int beat = 0; beat < beats; beat++) begin
      @(negedge clk);
      core_rsp_valid[core] = 1'b1;
      core_rsp_op[core] = op;
      core_rsp_id[core] = id[TXN_ID_W-1:0];
      core_rsp_addr[core] = {line, 6'h0};
      core_rsp_beat[core] = beat[0];
      core_rsp_data[core] = data[beat*BEAT_W+:BEAT_W];
      core_rsp_poison[core] = poison;
    end
    @(negedge clk);
    core_rsp_valid[core] = 1'b0;
  endtask

  task automatic data_rsp(input int core, input core_rsp_op_e op, input int id,
                          input line_addr_t line, input line_t data);
    l2_rsp(core, op, id, line, data, 1'b0, 2);
  endtask

  task automatic grantx_rsp(input int core, input int id, input line_addr_t line);
    l2_rsp(core, RSP_GRANTX, id, line, '0, 1'b0, 1);
  endtask

  task automatic wback_rsp(input int core, input line_addr_t line);
    l2_rsp(core, RSP_WBACK, 0, line, '0, 1'b0, 1);
  endtask

  task automatic l2_snp(input int core, input core_snp_op_e op, input line_addr_t line,
                        input int tag);
    @(negedge clk);
    core_snp_valid[core] = 1'b1;
    core_snp_op[core] = op;
    core_snp_addr[core] = {line, 6'h0};
    core_snp_tag[core] = tag[SNP_TAG_W-1:0];
    @(negedge clk);
    core_snp_valid[core] = 1'b0;
  endtask

  task automatic core_srsp(input int core, input core_srsp_op_e op, input int id, input int tag,
                           input line_addr_t line, input line_t data = '0,
                           input logic poison = 1'b0);
    int beats;
    beats = (op == SRSP_SNPACKDATA || op == SRSP_WBDATA) ? 2 : 1;
    for (int beat = 0; beat < beats; beat++) begin
      @(negedge clk);
      core_srsp_valid[core] = 1'b1;
      core_srsp_op[core] = op;
      core_srsp_id[core] = id[TXN_ID_W-1:0];
      core_srsp_tag[core] = tag[SNP_TAG_W-1:0];
      core_srsp_addr[core] = {line, 6'h0};
      core_srsp_beat[core] = beat[0];
      core_srsp_data[core] = data[beat*BEAT_W+:BEAT_W];
      core_srsp_poison[core] = poison;
    end
    @(negedge clk);
    core_srsp_valid[core] = 1'b0;
  endtask

  task automatic grant_ack(input int core, input int id, input line_addr_t line);
    core_srsp(core, SRSP_GRANTACK, id, 0, line);
  endtask

  // fabric messages
  function automatic req_tag_t own_tag(input int entry, input int gen = 0, input int attempt = 0);
    req_tag_t tag;
    tag = '0;
    tag.cluster = OWN;
    tag.epoch = epoch;
    tag.entry = entry[RAC_W-1:0];
    tag.gen = gen[GEN_W-1:0];
    tag.attempt = attempt[ATTEMPT_W-1:0];
    return tag;
  endfunction

  function automatic req_tag_t their_tag(input int entry);
    req_tag_t tag;
    tag = '0;
    tag.cluster = REQUESTER[CLUSTER_W-1:0];
    tag.epoch = 2'd1;
    tag.entry = entry[RAC_W-1:0];
    tag.gen = 4'd3;
    return tag;
  endfunction

  function automatic fab_hdr_t hdr(input msg_type_e msg_type, input node_t src, input node_t dst,
                                   input line_addr_t line, input req_tag_t tag, input int seq = 0,
                                   input epoch_t dst_epoch = '0, input grant_e grant = GRANT_NONE);
    fab_hdr_t h;
    h.msg_type = msg_type;
    h.src = src;
    h.dst = dst;
    h.addr = line;
    h.tag = tag;
    h.seq = seq[SEQ_W-1:0];
    h.dst_epoch = dst_epoch;
    h.grant = grant;
    h.dirty = msg_type inside {MSG_SHWB, MSG_PUTM};
    return h;
  endfunction

  function automatic fab_hdr_t out_hdr(input msg_type_e msg_type, input line_addr_t line,
                                       input req_tag_t tag, input grant_e grant = GRANT_NONE);
    return hdr(
        msg_type,
        {
          1'b0, OWN
        },
        msg_type == MSG_DATA ? REQUESTER : HOME_NODE,
        line,
        tag,
        0,
        epoch,
        grant
    );
  endfunction

  task automatic fab_out(input fab_hdr_t h, input line_t data = '0, input logic poison = 1'b0,
                         input logic bad_crc = 1'b0);
    vnet_e vnet;
    vnet = msg_vnet(h.msg_type);
    @(negedge clk);
    if (vnet == VNET_DAT) begin
      fab_dat_out_valid = 1'b1;
      fab_dat_out_msg   = {h, data, poison, crc_dat(h, data, poison) ^ {31'h0, bad_crc}};
    end else if (vnet == VNET_REQ) begin
      fab_req_out_valid = 1'b1;
      fab_req_out_msg   = {h, crc_hdr(h) ^ {31'h0, bad_crc}};
    end else begin
      fab_rsp_out_valid = 1'b1;
      fab_rsp_out_msg   = {h, crc_hdr(h) ^ {31'h0, bad_crc}};
    end
    @(negedge clk);
    fab_dat_out_valid = 1'b0;
    fab_req_out_valid = 1'b0;
    fab_rsp_out_valid = 1'b0;
  endtask

  // a Data and an RSP message transferred in the same cycle
  task automatic fab_out_pair(input fab_hdr_t data_hdr, input line_t data, input fab_hdr_t rsp_hdr);
    @(negedge clk);
    fab_dat_out_valid = 1'b1;
    fab_dat_out_msg   = {data_hdr, data, 1'b0, crc_dat(data_hdr, data, 1'b0)};
    fab_rsp_out_valid = 1'b1;
    fab_rsp_out_msg   = {rsp_hdr, crc_hdr(rsp_hdr)};
    @(negedge clk);
    fab_dat_out_valid = 1'b0;
    fab_rsp_out_valid = 1'b0;
  endtask

  task automatic fab_in(input fab_hdr_t h, input line_t data = '0, input logic poison = 1'b0,
                        input logic bad_crc = 1'b0);
    vnet_e vnet;
    vnet = msg_vnet(h.msg_type);
    @(negedge clk);
    if (vnet == VNET_DAT) begin
      fab_dat_in_valid = 1'b1;
      fab_dat_in_msg   = {h, data, poison, crc_dat(h, data, poison) ^ {31'h0, bad_crc}};
    end else if (vnet == VNET_FWD) begin
      fab_fwd_in_valid = 1'b1;
      fab_fwd_in_msg   = {h, crc_hdr(h) ^ {31'h0, bad_crc}};
    end else begin
      fab_rsp_in_valid = 1'b1;
      fab_rsp_in_msg   = {h, crc_hdr(h) ^ {31'h0, bad_crc}};
    end
    @(negedge clk);
    fab_dat_in_valid = 1'b0;
    fab_fwd_in_valid = 1'b0;
    fab_rsp_in_valid = 1'b0;
  endtask

  function automatic fab_hdr_t home_hdr(input msg_type_e msg_type, input line_addr_t line,
                                        input req_tag_t tag, input grant_e grant = GRANT_NONE,
                                        input int seq = 0);
    return hdr(msg_type, HOME_NODE, {1'b0, OWN}, line, tag, seq, epoch, grant);
  endfunction

  task automatic forward(input msg_type_e msg_type, input line_addr_t line, input int seq,
                         input int entry = 9);
    fab_in(home_hdr(msg_type, line, their_tag(entry), GRANT_NONE, seq));
  endtask

  function automatic line_t value(input int seed);
    line_t v;
    for (int i = 0; i < LINE_W / 32; i++) v[i*32+:32] = 32'h9e37_79b9 * (seed + 1) + i;
    return v;
  endfunction

  // reset and the ClusterReset handshake
  task automatic reset(input logic power_on, input logic acked = 1'b1);
    @(negedge clk);
    rst_n = 1'b0;
    por_n = !power_on;
    idle(3);
    rst_n = 1'b1;
    por_n = 1'b1;
    epoch = power_on ? 2'd0 : epoch + 2'd1;
    idle(SWEEP_CYCLES);
    fab_out(hdr(MSG_CLRESET, {1'b0, OWN}, HOME_NODE, '0, '0, 0, epoch));
    if (acked) fab_in(hdr(MSG_CLRESETACK, HOME_NODE, {1'b0, OWN}, '0, '0, 0, epoch));
  endtask

  // a ClusterReset transferred after idle(gap - 2) follows the previous one by gap cycles
  task automatic cluster_reset_after(input int gap, input epoch_t sent_epoch);
    idle(gap - 2);
    fab_out(hdr(MSG_CLRESET, {1'b0, OWN}, HOME_NODE, '0, '0, 0, sent_epoch));
  endtask

  task automatic cluster_reset_ack();
    fab_in(hdr(MSG_CLRESETACK, HOME_NODE, {1'b0, OWN}, '0, '0, 0, epoch));
  endtask

  task automatic expect_count(input string name, input int expected);
    int seen;
    idle(2);
    seen = bd_tlm_violations() - mark;
    check(seen == expected, $sformatf("%s: expected %0d flagged, model flagged %0d", name,
                                      expected, seen));
    if (seen == expected) $display("tlm_selftest: ok %s (%0d flagged)", name, seen);
    mark = bd_tlm_violations();
  endtask

  // read miss: GetS, Data with grant E, DataE, Unblock, GrantAck
  task automatic fill(input int core, input int id, input core_req_op_e op, input line_addr_t line,
                      input grant_e grant, input line_t data, input int entry = -1,
                      input int gen = 0);
    req_tag_t tag;
    msg_type_e request;
    core_rsp_op_e answer;
    request = op == REQ_RDS ? MSG_GETS : MSG_GETX;
    answer = op != REQ_RDS ? RSP_DATAM : grant == GRANT_S ? RSP_DATAS : RSP_DATAE;
    tag = own_tag(entry < 0 ? core * 8 + id : entry, gen);
    core_req(core, op, id, line);
    fab_out(out_hdr(request, line, tag));
    fab_in(home_hdr(MSG_DATA, line, tag, grant), data);
    data_rsp(core, answer, id, line, data);
    fab_out(out_hdr(MSG_UNBLOCK, line, tag));
    grant_ack(core, id, line);
  endtask

  // legal sequences
  task automatic legal_sharing();
    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1));
    core_req(1, REQ_RDS, 1, LA);
    l2_snp(0, SNP_SHARED, LA, 9);
    core_srsp(0, SRSP_SNPACKDATA, 0, 9, LA, value(2));
    data_rsp(1, RSP_DATAS, 1, LA, value(2));
    grant_ack(1, 1, LA);
    core_req(2, REQ_RDX, 0, LA);
    l2_snp(0, SNP_INV, LA, 10);
    l2_snp(1, SNP_INV, LA, 11);
    core_srsp(1, SRSP_SNPACK, 0, 11, LA);
    core_srsp(0, SRSP_SNPACK, 0, 10, LA);
    data_rsp(2, RSP_DATAM, 0, LA, value(2));
    grant_ack(2, 0, LA);
    core_srsp(2, SRSP_WBDATA, 0, 0, LA, value(3));
    wback_rsp(2, LA);
    forward(MSG_FWDGETS, LA, 0);
    fab_out(out_hdr(MSG_DATA, LA, their_tag(9), GRANT_S), value(3));
    fab_out(out_hdr(MSG_SHWB, LA, their_tag(9)), value(3));
    core_req(3, REQ_RDS, 2, LA);
    data_rsp(3, RSP_DATAS, 2, LA, value(3));
    grant_ack(3, 2, LA);
    forward(MSG_INV, LA, 1, 10);
    l2_snp(3, SNP_INV, LA, 12);
    core_srsp(3, SRSP_SNPACK, 0, 12, LA);
    fab_out(out_hdr(MSG_INVACK, LA, their_tag(10)));
    expect_count("hits, snoops, write-back, FwdGetS and Inv", 0);
  endtask

  task automatic legal_upgrade_evict();
    reset(1'b0);
    core_req(0, REQ_RDS, 0, LB);
    fab_out(out_hdr(MSG_GETS, LB, own_tag(0)));
    fab_in(home_hdr(MSG_NACK, LB, own_tag(0)));
    fab_out(out_hdr(MSG_GETS, LB, own_tag(0, 0, 1)));
    fab_in(home_hdr(MSG_DATA, LB, own_tag(0, 0, 1), GRANT_S), value(4));
    data_rsp(0, RSP_DATAS, 0, LB, value(4));
    fab_out(out_hdr(MSG_UNBLOCK, LB, own_tag(0, 0, 1)));
    grant_ack(0, 0, LB);
    core_req(0, REQ_UPG, 1, LB);
    fab_out(out_hdr(MSG_UPG, LB, own_tag(1)));
    fab_in(home_hdr(MSG_GRANTX, LB, own_tag(1)));
    grantx_rsp(0, 1, LB);
    fab_out(out_hdr(MSG_UNBLOCK, LB, own_tag(1)));
    grant_ack(0, 1, LB);
    core_srsp(0, SRSP_WBDATA, 0, 0, LB, value(5));
    wback_rsp(0, LB);
    fab_out(out_hdr(MSG_PUTM, LB, own_tag(3, 0)), value(5));
    fab_in(home_hdr(MSG_WBACK, LB, own_tag(3, 0)));
    fill(1, 0, REQ_RDS, LB, GRANT_E, value(6), 0, 1);
    expect_count("Nack and retry, Upg with GrantX, PutM and refill", 0);
  endtask

  task automatic legal_forward_orders();
    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(7));
    forward(MSG_FWDGETX, LA, 0);
    core_req(1, REQ_RDS, 0, LA);
    l2_snp(0, SNP_SHARED, LA, 8);
    core_srsp(0, SRSP_SNPACK, 0, 8, LA);
    data_rsp(1, RSP_DATAS, 0, LA, value(7));
    grant_ack(1, 0, LA);
    l2_snp(0, SNP_INV, LA, 64);
    l2_snp(1, SNP_INV, LA, 65);
    core_srsp(0, SRSP_SNPACK, 0, 64, LA);
    core_srsp(1, SRSP_SNPACK, 0, 65, LA);
    fab_out(out_hdr(MSG_DATA, LA, their_tag(9), GRANT_E), value(7));
    fab_out(out_hdr(MSG_FWDACK, LA, their_tag(9)));
    expect_count("a grant that overtakes a waiting FwdGetX", 0);

    fill(0, 1, REQ_RDS, LB, GRANT_E, value(8));
    forward(MSG_FWDGETX, LB, 1, 11);
    core_req(1, REQ_RDS, 1, LB);
    l2_snp(0, SNP_INV, LB, 66);
    core_srsp(0, SRSP_SNPACK, 0, 66, LB);
    fab_out(out_hdr(MSG_DATA, LB, their_tag(11), GRANT_E), value(8));
    fab_out(out_hdr(MSG_GETS, LB, own_tag(9)));
    fab_out(out_hdr(MSG_FWDACK, LB, their_tag(11)));
    expect_count("a FwdGetX that goes first, answers after the next GetS", 0);

    fill(2, 0, REQ_RDS, LC, GRANT_E, value(9));
    l2_snp(2, SNP_INV, LC, 12);
    core_srsp(2, SRSP_SNPACK, 0, 12, LC);
    forward(MSG_FWDGETX, LC, 2, 12);
    fab_out(out_hdr(MSG_NACKSD, LC, their_tag(12)));
    forward(MSG_INV, LC + 40'h100, 3, 13);
    fab_out(out_hdr(MSG_INVACK, LC + 40'h100, their_tag(13)));
    expect_count("NackSD after a silent drop, InvAck for an absent line", 0);
  endtask

  task automatic legal_wbb_forward();
    reset(1'b0);
    fill(0, 0, REQ_RDX, LA, GRANT_M, value(10));
    l2_snp(0, SNP_INV, LA, 20);
    core_srsp(0, SRSP_SNPACKDATA, 0, 20, LA, value(11));
    forward(MSG_FWDGETS, LA, 0);
    fab_out(out_hdr(MSG_DATA, LA, their_tag(9), GRANT_S), value(11));
    fab_out(out_hdr(MSG_SHWB, LA, their_tag(9)), value(11));
    fab_out(out_hdr(MSG_PUTM, LA, own_tag(5, 0)), value(11));
    fab_in(home_hdr(MSG_WBACK, LA, own_tag(5, 0)));
    expect_count("FwdGetS served from the write-back buffer before its PutM", 0);

    core_req(0, REQ_RDS, 1, LB);
    core_req(1, REQ_RDS, 1, LB);
    fab_out(out_hdr(MSG_GETS, LB, own_tag(1)));
    fab_in(home_hdr(MSG_DATA, LB, own_tag(1), GRANT_E), value(12));
    data_rsp(0, RSP_DATAS, 1, LB, value(12));
    data_rsp(1, RSP_DATAS, 1, LB, value(12));
    fab_out(out_hdr(MSG_UNBLOCK, LB, own_tag(1)));
    grant_ack(1, 1, LB);
    grant_ack(0, 1, LB);
    expect_count("two readers served from one fill", 0);

    core_req(3, REQ_RDS, 0, LC);
    fab_out(out_hdr(MSG_GETS, LC, own_tag(24)));
    fab_in(home_hdr(MSG_DATA, LC, own_tag(24), GRANT_E), value(13), 1'b0, 1'b1);
    fab_in(hdr(MSG_DATA, HOME_NODE, {1'b0, OWN}, LC, own_tag(24), 0, epoch, GRANT_E
           ) ^ (FAB_HDR_W'(1) << 22), value(14));
    fab_in(home_hdr(MSG_DATA, LC, own_tag(24), GRANT_E), value(13), 1'b1);
    l2_rsp(3, RSP_DATAE, 0, LC, value(13), 1'b1);
    fab_out(out_hdr(MSG_UNBLOCK, LC, own_tag(24)));
    grant_ack(3, 0, LC);
    forward(MSG_FWDGETX, LC, 1, 14);
    forward(MSG_FWDGETX, LC, 1, 14);
    l2_snp(3, SNP_INV, LC, 21);
    core_srsp(3, SRSP_SNPACK, 0, 21, LC);
    fab_out(out_hdr(MSG_DATA, LC, their_tag(14), GRANT_E), value(13), 1'b1);
    fab_out(out_hdr(MSG_FWDACK, LC, their_tag(14)));
    expect_count("corrupted and duplicated messages ignored, poison carried", 0);
  endtask

  task automatic legal_wbb_inv();
    reset(1'b0);
    fill(0, 0, REQ_RDX, LA, GRANT_M, value(20));
    l2_snp(0, SNP_INV, LA, 22);
    core_srsp(0, SRSP_SNPACKDATA, 0, 22, LA, value(21));
    fab_out(out_hdr(MSG_PUTM, LA, own_tag(6, 0)), value(21));
    forward(MSG_FWDGETS, LA, 0);
    fab_out(out_hdr(MSG_DATA, LA, their_tag(9), GRANT_S), value(21));
    fab_out(out_hdr(MSG_SHWB, LA, their_tag(9)), value(21));
    forward(MSG_INV, LA, 1, 10);
    fab_out(out_hdr(MSG_INVACK, LA, their_tag(10)));
    fab_in(home_hdr(MSG_WBACK, LA, own_tag(6, 0)));
    fill(1, 0, REQ_RDS, LA, GRANT_E, value(22), 1);
    expect_count("Inv for a line in the write-back buffer after a FwdGetS served from it", 0);

    fill(2, 0, REQ_RDX, LB, GRANT_M, value(23));
    l2_snp(2, SNP_INV, LB, 23);
    core_srsp(2, SRSP_SNPACKDATA, 0, 23, LB, value(24));
    forward(MSG_FWDGETS, LB, 2, 11);
    fab_out(out_hdr(MSG_DATA, LB, their_tag(11), GRANT_S), value(24));
    fab_out(out_hdr(MSG_SHWB, LB, their_tag(11)), value(24));
    forward(MSG_INV, LB, 3, 12);
    fab_out(out_hdr(MSG_INVACK, LB, their_tag(12)));
    fab_out(out_hdr(MSG_PUTM, LB, own_tag(7, 0)), value(24));
    fab_in(home_hdr(MSG_WBACK, LB, own_tag(7, 0)));
    expect_count("Inv answered from the write-back buffer before the PutM", 0);
  endtask

  task automatic legal_shared_ownership();
    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_S, value(15));
    core_req(1, REQ_RDX, 0, LA);
    fab_out(out_hdr(MSG_GETX, LA, own_tag(8)));
    fab_in(home_hdr(MSG_DATA, LA, own_tag(8), GRANT_M), value(15));
    l2_snp(0, SNP_INV, LA, 7);
    core_srsp(0, SRSP_SNPACK, 0, 7, LA);
    data_rsp(1, RSP_DATAM, 0, LA, value(15));
    fab_out(out_hdr(MSG_UNBLOCK, LA, own_tag(8)));
    grant_ack(1, 0, LA);
    expect_count("GetX for an RdX while the cluster holds S", 0);

    fill(0, 0, REQ_RDS, LB, GRANT_S, value(16), 2);
    core_req(1, REQ_RDS, 1, LB);
    data_rsp(1, RSP_DATAS, 1, LB, value(16));
    grant_ack(1, 1, LB);
    core_req(0, REQ_UPG, 1, LB);
    l2_snp(0, SNP_INV, LB, 8);
    core_srsp(0, SRSP_SNPACK, 0, 8, LB);
    fab_out(out_hdr(MSG_GETX, LB, own_tag(1)));
    fab_in(home_hdr(MSG_DATA, LB, own_tag(1), GRANT_M), value(16));
    l2_snp(1, SNP_INV, LB, 9);
    core_srsp(1, SRSP_SNPACK, 0, 9, LB);
    data_rsp(0, RSP_DATAM, 1, LB, value(16));
    fab_out(out_hdr(MSG_UNBLOCK, LB, own_tag(1)));
    grant_ack(0, 1, LB);
    expect_count("GetX for an Upg whose core lost its copy", 0);

    core_req(2, REQ_RDS, 0, LC);
    fab_out(out_hdr(MSG_GETS, LC, own_tag(16)));
    fab_in(home_hdr(MSG_DATA, LC, own_tag(16), GRANT_M), value(17));
    fab_in(home_hdr(MSG_DATA, LC, own_tag(16), GRANT_NONE), value(17));
    fab_in(home_hdr(MSG_DATA, LC, own_tag(16), GRANT_E), value(18));
    data_rsp(2, RSP_DATAE, 0, LC, value(18));
    fab_out(out_hdr(MSG_UNBLOCK, LC, own_tag(16)));
    grant_ack(2, 0, LC);
    expect_count("Data with grant M or none to a GetS ignored", 0);
  endtask

  // a read miss granted, its Unblock still owed
  task automatic granted_read(input int core, input line_addr_t line, input int entry,
                              input int gen, input line_t data);
    core_req(core, REQ_RDS, 0, line);
    fab_out(out_hdr(MSG_GETS, line, own_tag(entry, gen)));
    fab_in(home_hdr(MSG_DATA, line, own_tag(entry, gen), GRANT_E), data);
  endtask

  task automatic legal_early_request();
    reset(1'b0);
    granted_read(0, LA, 4, 0, value(30));
    core_req(1, REQ_RDS, 0, LB);
    fab_out(out_hdr(MSG_GETS, LB, own_tag(4, 1)));
    expect_count("next request of a RAC entry before the Unblock of its previous one", 0);

    data_rsp(0, RSP_DATAE, 0, LA, value(30));
    fab_out(out_hdr(MSG_UNBLOCK, LA, own_tag(4, 0)));
    grant_ack(0, 0, LA);
    expect_count("earlier Unblock after the next request", 0);

    fab_in(home_hdr(MSG_DATA, LB, own_tag(4, 1), GRANT_E), value(31));
    core_req(2, REQ_RDX, 0, LC);
    fab_out(out_hdr(MSG_GETX, LC, own_tag(4, 2)));
    fab_in(home_hdr(MSG_DATA, LC, own_tag(4, 2), GRANT_M), value(32));
    data_rsp(2, RSP_DATAM, 0, LC, value(32));
    data_rsp(1, RSP_DATAE, 0, LB, value(31));
    fab_out(out_hdr(MSG_UNBLOCK, LB, own_tag(4, 1)));
    fab_out(out_hdr(MSG_UNBLOCK, LC, own_tag(4, 2)));
    grant_ack(2, 0, LC);
    grant_ack(1, 0, LB);
    fill(3, 0, REQ_RDS, LC + 40'h100, GRANT_S, value(33), 4, 3);
    expect_count("two grants of one RAC entry owing their Unblocks, sent in order", 0);
  endtask

  // illegal sequences, one reset each
  task automatic bad_grants();
    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1));
    core_req(1, REQ_RDS, 0, LA);
    data_rsp(1, RSP_DATAE, 0, LA, value(1));
    expect_count("DataE while another L1 holds the line exclusive", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1));
    core_req(1, REQ_RDS, 0, LA);
    l2_snp(0, SNP_SHARED, LA, 3);
    core_srsp(0, SRSP_SNPACK, 0, 3, LA);
    data_rsp(1, RSP_DATAS, 0, LA, value(2));
    expect_count("DataS with a stale value", 1);

    reset(1'b0);
    data_rsp(4, RSP_DATAS, 3, LA, value(1));
    expect_count("response with no request", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_S, value(1));
    core_req(1, REQ_RDX, 0, LA);
    data_rsp(1, RSP_DATAM, 0, LA, value(1));
    expect_count("DataM while the cluster holds S", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1));
    core_req(1, REQ_UPG, 0, LA);
    grantx_rsp(1, 0, LA);
    expect_count("GrantX to a core that holds no copy", 1);

    reset(1'b0);
    core_req(0, REQ_RDS, 0, LA);
    fab_out(out_hdr(MSG_GETS, LA, own_tag(0)));
    fab_in(home_hdr(MSG_DATA, LA, own_tag(0), GRANT_E), value(1), 1'b1);
    data_rsp(0, RSP_DATAE, 0, LA, value(1));
    expect_count("poison dropped on the way to the core", 1);

    reset(1'b0);
    core_req(0, REQ_RDS, 0, LA);
    fab_out(out_hdr(MSG_GETS, LA, own_tag(0)));
    fab_in(home_hdr(MSG_DATA, LA, own_tag(0), GRANT_E), value(1));
    l2_rsp(0, RSP_DATAE, 0, LA, value(1), 1'b0, 1);
    l2_rsp(0, RSP_DATAE, 0, LA, value(1), 1'b0, 1);
    expect_count("beat 0 twice", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1));
    core_srsp(1, SRSP_WBDATA, 0, 0, LA, value(5));
    wback_rsp(1, LA);
    wback_rsp(0, LA);
    expect_count("WbAck with no WbData from the line's owner", 2);
  endtask

  task automatic bad_snoops();
    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1));
    l2_snp(3, SNP_INV, LA, 4);
    expect_count("SnpInv to a core that cannot hold the line", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_S, value(1));
    l2_snp(0, SNP_SHARED, LA, 4);
    expect_count("SnpShared to a core that holds S", 1);

    reset(1'b0);
    core_req(0, REQ_RDS, 0, LA);
    fab_out(out_hdr(MSG_GETS, LA, own_tag(0)));
    fab_in(home_hdr(MSG_DATA, LA, own_tag(0), GRANT_E), value(1));
    data_rsp(0, RSP_DATAE, 0, LA, value(1));
    l2_snp(0, SNP_INV, LA, 4);
    expect_count("snoop before the GrantAck", 1);
  endtask

  task automatic bad_requests();
    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1));
    core_req(1, REQ_RDS, 0, LA);
    fab_out(out_hdr(MSG_GETS, LA, own_tag(8)));
    expect_count("GetS for a line an L1 holds in the cluster", 1);

    reset(1'b0);
    core_req(0, REQ_UPG, 0, LA);
    fab_out(out_hdr(MSG_UPG, LA, own_tag(0)));
    expect_count("Upg for a line the cluster never held", 1);

    reset(1'b0);
    fab_out(out_hdr(MSG_GETX, LA, own_tag(0)));
    expect_count("GetX with no core request", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_S, value(1));
    core_req(1, REQ_RDX, 0, LA);
    fab_out(out_hdr(MSG_UPG, LA, own_tag(8)));
    expect_count("Upg for an RdX", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_S, value(1));
    core_req(0, REQ_UPG, 1, LA);
    fab_out(out_hdr(MSG_GETX, LA, own_tag(1)));
    expect_count("GetX for an Upg whose core holds S", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_S, value(1));
    core_req(1, REQ_RDS, 0, LA);
    data_rsp(1, RSP_DATAS, 0, LA, value(1));
    grant_ack(1, 0, LA);
    core_req(0, REQ_UPG, 1, LA);
    l2_snp(0, SNP_INV, LA, 5);
    core_srsp(0, SRSP_SNPACK, 0, 5, LA);
    fab_out(out_hdr(MSG_UPG, LA, own_tag(1)));
    expect_count("Upg for an Upg whose core lost its copy", 1);

    reset(1'b0);
    core_req(0, REQ_RDS, 0, LA);
    fab_out(hdr(MSG_GETS, {1'b0, OWN}, HOME_NODE, LA, own_tag(0) ^ REQ_TAG_W'(1 << 15)));
    expect_count("request tag with a stale epoch", 1);

    reset(1'b0);
    core_req(0, REQ_RDS, 0, LA);
    fab_out(out_hdr(MSG_GETS, LA, own_tag(0)), '0, 1'b0, 1'b1);
    expect_count("outbound CRC", 1);

    reset(1'b0);
    core_req(0, REQ_RDS, 0, LA);
    fab_out(out_hdr(MSG_GETS, LA, own_tag(0)));
    fab_out(out_hdr(MSG_UNBLOCK, LA, own_tag(0)));
    expect_count("Unblock with no grant", 1);

    reset(1'b0);
    core_req(0, REQ_RDS, 0, LA);
    fab_out(out_hdr(MSG_GETS, LA, own_tag(0)));
    fab_in(home_hdr(MSG_DATA, LA, own_tag(0), GRANT_E), value(1), 1'b0, 1'b1);
    fab_out(out_hdr(MSG_UNBLOCK, LA, own_tag(0)));
    expect_count("Unblock after Data with a bad CRC", 1);

    reset(1'b0);
    core_req(0, REQ_RDS, 0, LA);
    fab_out(out_hdr(MSG_GETS, LA, own_tag(0)));
    fab_in(home_hdr(MSG_DATA, LA, own_tag(0), GRANT_M), value(1));
    fab_out(out_hdr(MSG_UNBLOCK, LA, own_tag(0)));
    expect_count("Unblock after Data with grant M to a GetS", 1);

    reset(1'b0);
    core_req(0, REQ_RDS, 0, LA);
    fab_out(out_hdr(MSG_GETS, LA, own_tag(0)));
    fab_in(home_hdr(MSG_DATA, LA, own_tag(0), GRANT_NONE), value(1));
    data_rsp(0, RSP_DATAE, 0, LA, value(1));
    expect_count("DataE after Data with no grant", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDX, LA, GRANT_M, value(1));
    core_srsp(0, SRSP_WBDATA, 0, 0, LA, value(2));
    wback_rsp(0, LA);
    fab_out(out_hdr(MSG_PUTM, LA, own_tag(2)), value(2));
    core_req(1, REQ_RDS, 0, LA);
    fab_out(out_hdr(MSG_GETS, LA, own_tag(8)));
    expect_count("GetS while the line is in the write-back buffer", 2);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1));
    l2_snp(0, SNP_INV, LA, 5);
    core_srsp(0, SRSP_SNPACK, 0, 5, LA);
    fab_out(out_hdr(MSG_PUTM, LA, own_tag(2)), value(1));
    expect_count("PutM of a clean line", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDX, LA, GRANT_M, value(1));
    core_req(0, REQ_RDS, 1, LB);
    fab_out(out_hdr(MSG_GETS, LB, own_tag(1)));
    fab_in(home_hdr(MSG_DATA, LB, own_tag(1), GRANT_S), value(3));
    fab_out(out_hdr(MSG_PUTM, LB, own_tag(2)), value(3));
    fab_out(out_hdr(MSG_UNBLOCK, LB, own_tag(1)));
    expect_count("PutM before the Unblock of its line", 2);
  endtask

  task automatic bad_entry_order();
    reset(1'b0);
    granted_read(0, LA, 4, 0, value(1));
    granted_read(1, LB, 4, 1, value(2));
    fab_out(out_hdr(MSG_UNBLOCK, LB, own_tag(4, 1)));
    fab_out(out_hdr(MSG_UNBLOCK, LA, own_tag(4, 0)));
    expect_count("Unblock of a RAC entry's next request ahead of its previous one", 1);

    reset(1'b0);
    core_req(0, REQ_RDS, 0, LA);
    fab_out(out_hdr(MSG_GETS, LA, own_tag(4, 0)));
    core_req(1, REQ_RDS, 0, LB);
    fab_out(out_hdr(MSG_GETS, LB, own_tag(4, 1)));
    expect_count("new request of a RAC entry whose request is at the home", 1);

    reset(1'b0);
    core_req(0, REQ_RDS, 0, LA);
    fab_out(out_hdr(MSG_GETS, LA, own_tag(4, 0)));
    fab_in(home_hdr(MSG_NACK, LA, own_tag(4, 0)));
    core_req(1, REQ_RDS, 0, LB);
    fab_out(out_hdr(MSG_GETS, LB, own_tag(4, 1)));
    expect_count("new request of a Nacked RAC entry", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1), 4, 0);
    fab_out(out_hdr(MSG_UNBLOCK, LA, own_tag(4, 0)));
    expect_count("second Unblock for one grant", 1);
  endtask

  task automatic bad_forwards();
    reset(1'b0);
    fill(0, 0, REQ_RDX, LA, GRANT_M, value(1));
    l2_snp(0, SNP_INV, LA, 6);
    core_srsp(0, SRSP_SNPACKDATA, 0, 6, LA, value(2));
    forward(MSG_FWDGETX, LA, 0);
    fab_out(out_hdr(MSG_NACKSD, LA, their_tag(9)));
    expect_count("NackSD for a dirty line", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDX, LA, GRANT_M, value(1));
    l2_snp(0, SNP_SHARED, LA, 6);
    core_srsp(0, SRSP_SNPACKDATA, 0, 6, LA, value(2));
    forward(MSG_FWDGETS, LA, 0);
    fab_out(out_hdr(MSG_DATA, LA, their_tag(9), GRANT_S), value(2));
    fab_out(out_hdr(MSG_SHACK, LA, their_tag(9)));
    expect_count("ShAck for a dirty line", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1));
    l2_snp(0, SNP_INV, LA, 6);
    core_srsp(0, SRSP_SNPACK, 0, 6, LA);
    forward(MSG_FWDGETX, LA, 0);
    fab_out(out_hdr(MSG_DATA, LA, their_tag(9), GRANT_M), value(1));
    expect_count("Data with grant M for a clean line", 1);

    reset(1'b0);
    forward(MSG_FWDGETX, LA, 0);
    fab_out(out_hdr(MSG_NACKSD, LA, their_tag(9)));
    fab_out(out_hdr(MSG_NACKSD, LA, their_tag(9)));
    expect_count("two answers to one forward", 1);

    reset(1'b0);
    forward(MSG_FWDGETX, LA, 0);
    fab_out(out_hdr(MSG_NACKSD, LA, their_tag(9)));
    forward(MSG_FWDGETX, LA, 0);
    fab_out(out_hdr(MSG_NACKSD, LA, their_tag(9)));
    expect_count("answer to a replayed forward", 1);

    reset(1'b0);
    fab_in(home_hdr(MSG_FWDGETX, LA, their_tag(9)), '0, 1'b0, 1'b1);
    fab_in(hdr(MSG_FWDGETX, HOME_NODE, {1'b0, OWN}, LA, their_tag(9), 1, epoch + 2'd1));
    fab_in(hdr(MSG_FWDGETX, HOME_NODE, 4'd6, LA, their_tag(9), 2, epoch));
    fab_in(home_hdr(MSG_FWDGETX, LA, their_tag(9), GRANT_NONE, 200));
    fab_out(out_hdr(MSG_NACKSD, LA, their_tag(9)));
    expect_count("answer to forwards that fail the checks", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1));
    forward(MSG_INV, LA, 0);
    fab_out(out_hdr(MSG_INVACK, LA, their_tag(9)));
    expect_count("InvAck to an Inv that is illegal for an E line", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1));
    forward(MSG_FWDGETX, LA, 0);
    fab_out(out_hdr(MSG_DATA, LA, their_tag(9), GRANT_E), value(1));
    expect_count("forward answered before its L1 recall", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1));
    l2_snp(0, SNP_INV, LA, 6);
    core_srsp(0, SRSP_SNPACK, 0, 6, LA);
    forward(MSG_FWDGETX, LA, 0);
    fab_out(out_hdr(MSG_FWDACK, LA, their_tag(9)));
    fab_out(out_hdr(MSG_DATA, LA, their_tag(9), GRANT_E), value(1));
    expect_count("FwdAck before the Data to the requester", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1));
    l2_snp(0, SNP_SHARED, LA, 6);
    core_srsp(0, SRSP_SNPACK, 0, 6, LA);
    forward(MSG_FWDGETS, LA, 0);
    fab_out(out_hdr(MSG_SHACK, LA, their_tag(9)));
    fab_out(out_hdr(MSG_DATA, LA, their_tag(9), GRANT_S), value(1));
    expect_count("ShAck before the Data to the requester", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDX, LA, GRANT_M, value(1));
    l2_snp(0, SNP_SHARED, LA, 6);
    core_srsp(0, SRSP_SNPACKDATA, 0, 6, LA, value(2));
    forward(MSG_FWDGETS, LA, 0);
    fab_out(out_hdr(MSG_SHWB, LA, their_tag(9)), value(2));
    fab_out(out_hdr(MSG_DATA, LA, their_tag(9), GRANT_S), value(2));
    expect_count("ShWb before the Data to the requester", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1));
    l2_snp(0, SNP_INV, LA, 6);
    core_srsp(0, SRSP_SNPACK, 0, 6, LA);
    forward(MSG_FWDGETX, LA, 0);
    fab_out_pair(out_hdr(MSG_DATA, LA, their_tag(9), GRANT_E), value(1),
                 out_hdr(MSG_FWDACK, LA, their_tag(9)));
    expect_count("FwdAck in the cycle of its Data", 1);

    reset(1'b0);
    fill(0, 0, REQ_RDX, LA, GRANT_M, value(1));
    l2_snp(0, SNP_INV, LA, 6);
    core_srsp(0, SRSP_SNPACKDATA, 0, 6, LA, value(2));
    forward(MSG_FWDGETX, LA, 0);
    fab_out(out_hdr(MSG_FWDACK, LA, their_tag(9)));
    fab_out(out_hdr(MSG_DATA, LA, their_tag(9), GRANT_M), value(2));
    fab_out(out_hdr(MSG_PUTM, LA, own_tag(2)), value(2));
    expect_count("FwdAck from the write-back buffer before its Data", 1);
  endtask

  task automatic bad_ports();
    reset(1'b0);
    @(negedge clk);
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    epoch = epoch + 2'd1;
    idle(8);
    fab_out(hdr(MSG_CLRESET, {1'b0, OWN}, HOME_NODE, '0, '0, 0, epoch));
    expect_count("transfer during the directory sweep", 1);
    idle(SWEEP_CYCLES);
    fab_out(hdr(MSG_CLRESET, {1'b0, OWN}, HOME_NODE, '0, '0, 0, epoch + 2'd1));
    expect_count("ClusterReset with a wrong epoch", 1);
    core_req(0, REQ_RDS, 0, LA);
    expect_count("core request before ClusterResetAck", 1);

    reset(1'b0);
    core_req(0, REQ_RDS, 0, LA);
    @(negedge clk);
    fab_req_out_ready = 1'b0;
    fab_req_out_valid = 1'b1;
    fab_req_out_msg = {
      out_hdr(MSG_GETS, LA, own_tag(0)), crc_hdr(out_hdr(MSG_GETS, LA, own_tag(0)))
    };
    @(negedge clk);
    fab_req_out_msg = {
      out_hdr(MSG_GETS, LA, own_tag(1)), crc_hdr(out_hdr(MSG_GETS, LA, own_tag(1)))
    };
    @(negedge clk);
    fab_req_out_ready = 1'b1;
    @(negedge clk);
    fab_req_out_valid = 1'b0;
    expect_count("payload changed while ready was low", 1);

    @(negedge clk);
    rst_n = 1'b0;
    fab_req_out_valid = 1'b1;
    fab_req_out_msg = {
      out_hdr(MSG_GETS, LA, own_tag(0)), crc_hdr(out_hdr(MSG_GETS, LA, own_tag(0)))
    };
    fab_fwd_in_valid = 1'b1;
    fab_fwd_in_msg = {
      home_hdr(MSG_INV, LA, their_tag(9)), crc_hdr(home_hdr(MSG_INV, LA, their_tag(9)))
    };
    @(negedge clk);
    fab_req_out_valid = 1'b0;
    fab_fwd_in_valid  = 1'b0;
    expect_count("input and output taken at the first edge of a reset", 2);
    fab_out(out_hdr(MSG_GETS, LA, own_tag(0)));
    expect_count("output sent in the second cycle of a reset", 1);
    reset(1'b0);
    expect_count("reset after a reset", 0);

    @(negedge clk);
    rst_n = 1'b0;
    por_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    por_n = 1'b1;
    epoch = '0;
    idle(SWEEP_CYCLES);
    fab_out(hdr(MSG_CLRESET, {1'b0, OWN}, HOME_NODE, '0, '0, 0, 2'd1));
    expect_count("ClusterReset epoch 1 after a power-on reset", 1);
    reset(1'b0);
    reset(1'b0);
    reset(1'b0);
    reset(1'b1);
    expect_count("epoch through 3 and back to 0 at power-on", 0);
  endtask

  // a resend held at the port while its ack arrives, with a core request meanwhile if asked
  task automatic resend_meets_ack(input bit with_request);
    fab_hdr_t h;
    reset(1'b0, 1'b0);
    h = hdr(MSG_CLRESET, {1'b0, OWN}, HOME_NODE, '0, '0, 0, epoch);
    idle(4094);
    @(negedge clk);
    fab_rsp_out_ready = 1'b0;
    fab_rsp_out_valid = 1'b1;
    fab_rsp_out_msg   = {h, crc_hdr(h)};
    cluster_reset_ack();
    if (with_request) core_req(0, REQ_RDS, 0, LA);
    @(negedge clk);
    fab_rsp_out_ready = 1'b1;
    @(negedge clk);
    fab_rsp_out_valid = 1'b0;
  endtask

  // ClusterReset resent when its ack is late
  task automatic cluster_reset_resend();
    fab_hdr_t h;

    reset(1'b0, 1'b0);
    cluster_reset_after(4096, epoch);
    cluster_reset_after(4100, epoch);
    cluster_reset_ack();
    fill(0, 0, REQ_RDS, LA, GRANT_E, value(1));
    expect_count("ClusterReset resent twice without an ack", 0);

    resend_meets_ack(1'b0);
    expect_count("resend offered before the ack and taken after it", 0);

    resend_meets_ack(1'b1);
    expect_count("core request while the resend met by its ack still waits", 1);

    reset(1'b0, 1'b0);
    cluster_reset_after(4095, epoch);
    expect_count("ClusterReset resent after 4095 cycles", 1);

    reset(1'b0, 1'b0);
    cluster_reset_after(4096, epoch + 2'd1);
    expect_count("ClusterReset resent with another epoch", 1);

    reset(1'b0, 1'b0);
    cluster_reset_ack();
    cluster_reset_after(5000, epoch);
    expect_count("ClusterReset resent after its ack", 1);

    reset(1'b0, 1'b0);
    idle(20);
    cluster_reset_ack();
    h = hdr(MSG_CLRESET, {1'b0, OWN}, HOME_NODE, '0, '0, 0, epoch);
    idle(4090);
    @(negedge clk);
    fab_rsp_out_ready = 1'b0;
    fab_rsp_out_valid = 1'b1;
    fab_rsp_out_msg   = {h, crc_hdr(h)};
    idle(3);
    fab_rsp_out_ready = 1'b1;
    @(negedge clk);
    fab_rsp_out_valid = 1'b0;
    expect_count("resend offered after the ack", 1);
  endtask

  initial begin
    rst_n = 1'b0;
    por_n = 1'b0;
    apb_rst_n = 1'b0;
    cluster_id = OWN;
    core_req_valid = '0;
    core_req_op = '0;
    core_req_id = '0;
    core_req_addr = '0;
    core_rsp_valid = '0;
    core_rsp_op = '0;
    core_rsp_id = '0;
    core_rsp_addr = '0;
    core_rsp_beat = '0;
    core_rsp_data = '0;
    core_rsp_poison = '0;
    core_snp_valid = '0;
    core_snp_op = '0;
    core_snp_addr = '0;
    core_snp_tag = '0;
    core_srsp_valid = '0;
    core_srsp_op = '0;
    core_srsp_id = '0;
    core_srsp_tag = '0;
    core_srsp_addr = '0;
    core_srsp_beat = '0;
    core_srsp_data = '0;
    core_srsp_poison = '0;
    fab_req_out_valid = 1'b0;
    fab_req_out_msg = '0;
    fab_rsp_out_valid = 1'b0;
    fab_rsp_out_msg = '0;
    fab_dat_out_valid = 1'b0;
    fab_dat_out_msg = '0;
    fab_fwd_in_valid = 1'b0;
    fab_fwd_in_msg = '0;
    fab_rsp_in_valid = 1'b0;
    fab_rsp_in_msg = '0;
    fab_dat_in_valid = 1'b0;
    fab_dat_in_msg = '0;
    core_req_ready = '1;
    core_rsp_ready = '1;
    core_snp_ready = '1;
    core_srsp_ready = '1;
    fab_req_out_ready = 1'b1;
    fab_rsp_out_ready = 1'b1;
    fab_dat_out_ready = 1'b1;
    fab_fwd_in_ready = 1'b1;
    fab_rsp_in_ready = 1'b1;
    fab_dat_in_ready = 1'b1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_prdata = '0;
    apb_pready = 1'b0;
    apb_pslverr = 1'b0;
    irq = 1'b0;
    error_limit = 0;
    epoch = '0;

    bd_tlm_set_expect(1);
    mark = bd_tlm_violations();
    reset(1'b1);
    expect_count("power-on reset", 0);
    legal_sharing();
    legal_upgrade_evict();
    legal_forward_orders();
    legal_wbb_forward();
    legal_wbb_inv();
    legal_shared_ownership();
    legal_early_request();
    bad_grants();
    bad_snoops();
    bad_requests();
    bad_entry_order();
    bad_forwards();
    bad_ports();
    cluster_reset_resend();

    finish("tlm_selftest", $sformatf("%0d cases agree with the model", checks - errors));
  end

endmodule
