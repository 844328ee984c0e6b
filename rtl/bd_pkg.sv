package bd_pkg;

  // geometry, smaller in the whole-tracker proof
`ifdef BD_CORE_W
  localparam int CORE_W = `BD_CORE_W;
`else
  localparam int CORE_W = 3;
`endif
  localparam int NUM_CORES = 1 << CORE_W;
`ifdef BD_TXN_ID_W
  localparam int TXN_ID_W = `BD_TXN_ID_W;
`else
  localparam int TXN_ID_W = 3;
`endif
  localparam int NUM_CLUSTERS = 8;
  localparam int CLUSTER_W = 3;
  // fabric node ids: clusters 0 to 7, the home (global directory) above them
  localparam int NODE_W = 4;
  localparam int NUM_BANKS = 4;
  localparam int BANK_W = 2;
  localparam int NUM_WAYS = 16;
  localparam int WAY_W = 4;
  // addr_bank reads line address bits up to 15, so BD_PA_W must be 22 or more
`ifdef BD_PA_W
  localparam int PA_W = `BD_PA_W;
`else
  localparam int PA_W = 46;
`endif
  localparam int LINE_OFFSET_W = 6;
  localparam int LINE_ADDR_W = PA_W - LINE_OFFSET_W;
  localparam int BEAT_W = 256;
  localparam int LINE_W = 512;
  localparam int BEATS = 2;
  localparam int WORD_W = 64;
  localparam int ECC_W = 8;
  localparam int CODEWORD_W = WORD_W + ECC_W;
  localparam int WORDS_PER_LINE = LINE_W / WORD_W;
  localparam int LINE_ECC_W = WORDS_PER_LINE * CODEWORD_W;

`ifdef BD_REDUCED
  localparam int SET_W = 6;
`else
  localparam int SET_W = 8;
`endif
  localparam int NUM_SETS = 1 << SET_W;
  // the tag is every line-address bit above bank and set, so nothing aliases
  localparam int TAG_W = LINE_ADDR_W - BANK_W - SET_W;
  localparam int LINE_INDEX_W = SET_W + WAY_W;

  // transaction resources
  localparam int NUM_TRK = NUM_CORES * (1 << TXN_ID_W);
  localparam int TRK_W = CORE_W + TXN_ID_W;
  // the formal proofs of the RAC run with fewer entries
`ifdef BD_RAC_ENTRIES
  localparam int NUM_RAC = `BD_RAC_ENTRIES;
`else
  localparam int NUM_RAC = 64;
`endif
  localparam int RAC_W = 6;
  localparam int NUM_FWD = 16;
  localparam int FWD_W = 4;
  localparam int NUM_WBB = 16;
  localparam int WBB_W = 4;
  localparam int RSP_LINES = 5;
  localparam int RSP_SLOT_W = $clog2(RSP_LINES);
  localparam int GEN_W = 4;
  localparam int ATTEMPT_W = 4;
  localparam int EPOCH_W = 2;
  localparam int SEQ_W = 16;
  localparam int FWD_WINDOW = 128;
  localparam int SNP_TAG_W = 7;
  localparam int BACKOFF_CAP = 256;
  localparam int SWEEP_CYCLES = NUM_SETS;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [CORE_W-1:0] core_t;
  typedef logic [TXN_ID_W-1:0] txn_id_t;
  typedef logic [CLUSTER_W-1:0] cluster_t;
  typedef logic [NODE_W-1:0] node_t;
  localparam node_t HOME_NODE = 4'd8;
  typedef logic [TRK_W-1:0] trk_idx_t;
  typedef logic [RAC_W-1:0] rac_idx_t;
  typedef logic [FWD_W-1:0] fwd_idx_t;
  typedef logic [WBB_W-1:0] wbb_idx_t;
  typedef logic [NUM_CORES-1:0] core_vec_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [SNP_TAG_W-1:0] snp_tag_t;

  // core channels
  typedef enum logic [1:0] {
    REQ_RDS  = 2'd0,
    REQ_RDX  = 2'd1,
    REQ_UPG  = 2'd2,
    REQ_RSVD = 2'd3
  } core_req_op_e;

  typedef enum logic [2:0] {
    RSP_DATAS  = 3'd0,
    RSP_DATAE  = 3'd1,
    RSP_DATAM  = 3'd2,
    RSP_GRANTX = 3'd3,
    RSP_WBACK  = 3'd4
  } core_rsp_op_e;

  typedef enum logic {
    SNP_SHARED = 1'b0,
    SNP_INV = 1'b1
  } core_snp_op_e;

  typedef enum logic [1:0] {
    SRSP_SNPACK = 2'd0,
    SRSP_SNPACKDATA = 2'd1,
    SRSP_WBDATA = 2'd2,
    SRSP_GRANTACK = 2'd3
  } core_srsp_op_e;

  // a snoop tag names a tracker entry, or a forward entry when the top bit is set
  localparam int SNP_TAG_FWD_BIT = SNP_TAG_W - 1;

  // fabric messages
  typedef enum logic [4:0] {
    MSG_NONE = 5'd0,
    MSG_GETS = 5'd1,
    MSG_GETX = 5'd2,
    MSG_UPG = 5'd3,
    MSG_FWDGETS = 5'd4,
    MSG_FWDGETX = 5'd5,
    MSG_INV = 5'd6,
    MSG_UNBLOCK = 5'd8,
    MSG_FWDACK = 5'd9,
    MSG_SHACK = 5'd10,
    MSG_INVACK = 5'd11,
    MSG_NACKSD = 5'd12,
    MSG_CLRESET = 5'd13,
    MSG_GRANTX = 5'd16,
    MSG_NACK = 5'd17,
    MSG_WBACK = 5'd18,
    MSG_CLRESETACK = 5'd19,
    MSG_DATA = 5'd24,
    MSG_SHWB = 5'd25,
    MSG_PUTM = 5'd26
  } msg_type_e;

  typedef enum logic [1:0] {
    VNET_REQ = 2'd0,
    VNET_FWD = 2'd1,
    VNET_RSP = 2'd2,
    VNET_DAT = 2'd3
  } vnet_e;

  typedef enum logic [1:0] {
    GRANT_NONE = 2'd0,
    GRANT_S = 2'd1,
    GRANT_E = 2'd2,
    GRANT_M = 2'd3
  } grant_e;

  // requester tag: names the request a message belongs to
  typedef struct packed {
    cluster_t cluster;
    epoch_t epoch;
    logic [RAC_W-1:0] entry;
    logic [GEN_W-1:0] gen;
    logic [ATTEMPT_W-1:0] attempt;
    logic escalated;
  } req_tag_t;

  localparam int REQ_TAG_W = $bits(req_tag_t);

  typedef struct packed {
    msg_type_e msg_type;
    node_t src;
    node_t dst;
    line_addr_t addr;
    req_tag_t tag;
    logic [SEQ_W-1:0] seq;
    epoch_t dst_epoch;
    grant_e grant;
    logic dirty;
  } fab_hdr_t;

  localparam int FAB_HDR_W = $bits(fab_hdr_t);
  localparam int CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'h04C1_1DB7;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  // a fabric message as carried on a port: header, payload and check word
  typedef struct packed {
    fab_hdr_t hdr;
    logic [CRC_W-1:0] crc;
  } fab_msg_t;

  typedef struct packed {
    fab_hdr_t hdr;
    line_t data;
    logic poison;
    logic [CRC_W-1:0] crc;
  } fab_dat_t;

  localparam int FAB_MSG_W = $bits(fab_msg_t);
  localparam int FAB_DAT_W = $bits(fab_dat_t);

  // CRC-32, MSB first, no reflection, no final inversion
  `include "bd_crc_table.svh"

  function automatic logic [CRC_W-1:0] crc_hdr(input fab_hdr_t hdr);
    logic [FAB_HDR_W-1:0] bits;
    bits = hdr;
    for (int k = 0; k < CRC_W; k++) crc_hdr[k] = CRC_HDR_BASE[k] ^ (^(bits & CRC_HDR_MASK[k]));
  endfunction

  function automatic logic [CRC_W-1:0] crc_dat(input fab_hdr_t hdr, input line_t data,
                                               input logic poison);
    logic [FAB_HDR_W+LINE_W:0] bits;
    bits = {hdr, data, poison};
    for (int k = 0; k < CRC_W; k++) crc_dat[k] = CRC_DAT_BASE[k] ^ (^(bits & CRC_DAT_MASK[k]));
  endfunction

  function automatic vnet_e msg_vnet(input msg_type_e msg_type);
    case (msg_type)
      MSG_GETS, MSG_GETX, MSG_UPG: msg_vnet = VNET_REQ;
      MSG_FWDGETS, MSG_FWDGETX, MSG_INV: msg_vnet = VNET_FWD;
      MSG_DATA, MSG_SHWB, MSG_PUTM: msg_vnet = VNET_DAT;
      default: msg_vnet = VNET_RSP;
    endcase
  endfunction

  // address split
  function automatic bank_t addr_bank(input line_addr_t addr);
    addr_bank = addr[1:0] ^ addr[11:10] ^ addr[13:12] ^ addr[15:14];
  endfunction

  function automatic set_t addr_set(input line_addr_t addr);
    addr_set = addr[BANK_W+:SET_W];
  endfunction

  function automatic tag_t addr_tag(input line_addr_t addr);
    addr_tag = addr[LINE_ADDR_W-1:BANK_W+SET_W];
  endfunction

  // two lines that share a bank and a set compete for the same ways
  function automatic logic same_set(input line_addr_t a, input line_addr_t b);
    same_set = (addr_bank(a) == addr_bank(b)) && (addr_set(a) == addr_set(b));
  endfunction

  function automatic line_addr_t make_addr(input bank_t bank, input set_t set, input tag_t tag);
    line_addr_t addr;
    addr = {tag, set, 2'b00};
    addr[1:0] = bank ^ addr[11:10] ^ addr[13:12] ^ addr[15:14];
    make_addr = addr;
  endfunction

  // directory
  typedef enum logic [1:0] {
    CL_I = 2'd0,
    CL_S = 2'd1,
    CL_E = 2'd2,
    CL_M = 2'd3
  } cl_state_e;

  typedef struct packed {
    cl_state_e state;
    core_vec_t sharers;
    logic l1_excl;
    logic busy;
    logic poison;
  } dir_entry_t;

  localparam int DIR_ENTRY_W = $bits(dir_entry_t);
  localparam int PLRU_W = NUM_WAYS - 1;

  // error syndromes
  typedef enum logic [4:0] {
    SYN_NONE = 5'd0,
    SYN_CRC = 5'd1,
    SYN_BAD_TYPE = 5'd2,
    SYN_BAD_VNET = 5'd3,
    SYN_BAD_DST = 5'd4,
    SYN_BAD_SRC = 5'd5,
    SYN_STALE_EPOCH = 5'd6,
    SYN_SEQ_WINDOW = 5'd7,
    SYN_SEQ_REPLAY = 5'd8,
    SYN_NO_ENTRY = 5'd9,
    SYN_STALE_TAG = 5'd10,
    SYN_ADDR_MISMATCH = 5'd11,
    SYN_UNEXPECTED = 5'd12,
    SYN_FWD_ILLEGAL = 5'd13,
    SYN_REQ_ID_BUSY = 5'd14,
    SYN_REQ_OPCODE = 5'd15,
    SYN_SNP_NOT_PENDING = 5'd16,
    SYN_GRANTACK_NONE = 5'd17,
    SYN_WB_NOT_OWNER = 5'd18,
    SYN_ECC_CORRECTED = 5'd19,
    SYN_ECC_UNCORRECTED = 5'd20,
    SYN_SRSP_BEAT = 5'd21
  } syndrome_e;

  typedef enum logic [2:0] {
    ERRC_INTEGRITY = 3'd0,
    ERRC_FORMAT = 3'd1,
    ERRC_STALE = 3'd2,
    ERRC_REPLAY = 3'd3,
    ERRC_PROTOCOL = 3'd4,
    ERRC_CORE = 3'd5,
    ERRC_ECC_CORR = 3'd6,
    ERRC_ECC_UNCORR = 3'd7
  } err_class_e;

  localparam int NUM_ERR_CLASSES = 8;

  typedef enum logic [2:0] {
    ERR_SRC_FABRIC = 3'd0,
    ERR_SRC_CORE = 3'd1,
    ERR_SRC_TRACKER = 3'd2,
    ERR_SRC_RAC = 3'd3,
    ERR_SRC_FWD = 3'd4,
    ERR_SRC_WBB = 3'd5,
    ERR_SRC_ECC = 3'd6
  } err_src_e;

  // one error-log record
  typedef struct packed {
    syndrome_e syndrome;
    err_src_e source;
    logic [4:0] msg_type;
    node_t src_node;
    core_t core;
    line_addr_t addr;
  } err_rec_t;

  localparam int ERR_REC_W = $bits(err_rec_t);

  function automatic err_class_e syndrome_class(input syndrome_e syndrome);
    case (syndrome)
      SYN_CRC: syndrome_class = ERRC_INTEGRITY;
      SYN_BAD_TYPE, SYN_BAD_VNET, SYN_BAD_DST, SYN_BAD_SRC: syndrome_class = ERRC_FORMAT;
      SYN_STALE_EPOCH, SYN_STALE_TAG: syndrome_class = ERRC_STALE;
      SYN_SEQ_WINDOW, SYN_SEQ_REPLAY: syndrome_class = ERRC_REPLAY;
      SYN_NO_ENTRY, SYN_ADDR_MISMATCH, SYN_UNEXPECTED, SYN_FWD_ILLEGAL:
      syndrome_class = ERRC_PROTOCOL;
      SYN_ECC_CORRECTED: syndrome_class = ERRC_ECC_CORR;
      SYN_ECC_UNCORRECTED: syndrome_class = ERRC_ECC_UNCORR;
      default: syndrome_class = ERRC_CORE;
    endcase
  endfunction

  // bank passes
  typedef enum logic [3:0] {
    PASS_REQ = 4'd0,
    PASS_WB = 4'd1,
    PASS_SNPDONE = 4'd2,
    PASS_EVICT = 4'd3,
    PASS_FILL = 4'd4,
    PASS_FWD = 4'd5,
    PASS_FWDDONE = 4'd6,
    PASS_POISON = 4'd7
  } pass_kind_e;

  typedef struct packed {
    pass_kind_e kind;
    line_addr_t addr;
    trk_idx_t trk;
    core_req_op_e op;
    logic replay;
    rac_idx_t rac;
    fwd_idx_t fwd;
    msg_type_e fwd_type;
    way_t way;
    grant_e grant;
    core_vec_t cores;
    logic has_data;
    logic dirty;
    logic poison;
    line_t data;
  } pass_t;

  localparam int PASS_W = $bits(pass_t);

  // a pass without its line, as the tracker offers it
  typedef struct packed {
    pass_kind_e kind;
    line_addr_t addr;
    trk_idx_t trk;
    core_req_op_e op;
    logic replay;
    rac_idx_t rac;
    fwd_idx_t fwd;
    msg_type_e fwd_type;
    way_t way;
    grant_e grant;
    core_vec_t cores;
    logic has_data;
    logic dirty;
    logic poison;
  } pass_ctl_t;

  function automatic pass_t join_pass(input pass_ctl_t ctl, input line_t data);
    join_pass = '0;
    join_pass.kind = ctl.kind;
    join_pass.addr = ctl.addr;
    join_pass.trk = ctl.trk;
    join_pass.op = ctl.op;
    join_pass.replay = ctl.replay;
    join_pass.rac = ctl.rac;
    join_pass.fwd = ctl.fwd;
    join_pass.fwd_type = ctl.fwd_type;
    join_pass.way = ctl.way;
    join_pass.grant = ctl.grant;
    join_pass.cores = ctl.cores;
    join_pass.has_data = ctl.has_data;
    join_pass.dirty = ctl.dirty;
    join_pass.poison = ctl.poison;
    join_pass.data = data;
  endfunction

  // results the bank reports from P2
  typedef enum logic [3:0] {
    EVT_NONE = 4'd0,
    EVT_GRANT = 4'd1,
    EVT_WAIT = 4'd2,
    EVT_MERGE = 4'd3,
    EVT_SNOOP = 4'd4,
    EVT_MISS = 4'd5,
    EVT_WB_DONE = 4'd6,
    EVT_EVICT_DONE = 4'd7,
    EVT_FILL_DONE = 4'd8,
    EVT_FWD_RESULT = 4'd9,
    EVT_RETRY = 4'd10,
    EVT_DONE = 4'd11
  } evt_kind_e;

  typedef enum logic [2:0] {
    FWDR_NOT_HELD = 3'd0,
    FWDR_WAIT = 3'd1,
    FWDR_RECALL = 3'd2,
    FWDR_DATA = 3'd3,
    FWDR_WBB = 3'd4,
    FWDR_ILLEGAL = 3'd5
  } fwd_result_e;

  typedef struct packed {
    evt_kind_e kind;
    line_addr_t addr;
    trk_idx_t trk;
    trk_idx_t owner;
    logic owner_is_fwd;
    rac_idx_t rac;
    fwd_idx_t fwd;
    wbb_idx_t wbb;
    msg_type_e msg_type;
    fwd_result_e fwd_result;
    core_snp_op_e snp_op;
    core_vec_t cores;
    way_t way;
    line_addr_t victim_addr;
    logic victim_valid;
    logic victim_dirty;
    core_vec_t victim_sharers;
    logic dirty;
  } bank_evt_t;

  // a line for a core's response buffer
  typedef struct packed {
    core_rsp_op_e op;
    txn_id_t id;
    line_addr_t addr;
    logic [BEATS-1:0] poison;
    line_t data;
  } rsp_line_t;

  // a request from a core as ingress hands it to a bank
  typedef struct packed {
    core_t core;
    txn_id_t id;
    core_req_op_e op;
    line_addr_t addr;
  } core_req_t;

  // a snoop for a core
  typedef struct packed {
    core_t core;
    core_snp_op_e op;
    line_addr_t addr;
    snp_tag_t tag;
  } snoop_t;

  // a snoop response with its data assembled
  typedef struct packed {
    core_t core;
    core_srsp_op_e op;
    snp_tag_t tag;
    txn_id_t id;
    line_addr_t addr;
    logic [BEATS-1:0] poison;
    line_t data;
  } srsp_line_t;

  // the same without its data, as the tracker takes it
  typedef struct packed {
    core_t core;
    core_srsp_op_e op;
    snp_tag_t tag;
    txn_id_t id;
    line_addr_t addr;
    logic [BEATS-1:0] poison;
  } srsp_ctl_t;

  function automatic srsp_ctl_t srsp_ctl(input srsp_line_t srsp);
    srsp_ctl.core = srsp.core;
    srsp_ctl.op = srsp.op;
    srsp_ctl.tag = srsp.tag;
    srsp_ctl.id = srsp.id;
    srsp_ctl.addr = srsp.addr;
    srsp_ctl.poison = srsp.poison;
  endfunction

  // response a fill gives each reader: one reader may keep E, merged readers share
  function automatic core_rsp_op_e fill_rsp_op(input core_req_op_e op, input grant_e grant,
                                               input logic has_data, input logic single_reader);
    if (op != REQ_RDS) fill_rsp_op = has_data ? RSP_DATAM : RSP_GRANTX;
    else if (grant == GRANT_S || !single_reader) fill_rsp_op = RSP_DATAS;
    else fill_rsp_op = RSP_DATAE;
  endfunction

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

endpackage
