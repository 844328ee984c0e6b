package bd_rac_pkg;
  import bd_pkg::*;

  localparam int DELAY_W = $clog2(BACKOFF_CAP) + 1;
  localparam int BUF_W = LINE_W + 1;
  localparam int MSG_TYPE_W = $bits(msg_type_e);
  localparam int GRANT_W = $bits(grant_e);

  typedef enum logic [2:0] {
    R_IDLE,
    R_SEND,
    R_WAIT,
    R_BACKOFF,
    R_RETRY,
    R_DATA,
    R_FILL
  } rac_state_e;

  function automatic req_tag_t make_tag(input cluster_t cluster, input epoch_t epoch,
                                        input rac_idx_t entry, input logic [GEN_W-1:0] gen,
                                        input logic [ATTEMPT_W-1:0] attempt, input logic escalated);
    make_tag.cluster = cluster;
    make_tag.epoch = epoch;
    make_tag.entry = entry;
    make_tag.gen = gen;
    make_tag.attempt = attempt;
    make_tag.escalated = escalated;
  endfunction

  function automatic fab_hdr_t home_hdr(input msg_type_e msg_type, input cluster_t cluster,
                                        input line_addr_t addr, input req_tag_t tag);
    home_hdr = '0;
    home_hdr.msg_type = msg_type;
    home_hdr.src = node_t'(cluster);
    home_hdr.dst = HOME_NODE;
    home_hdr.addr = addr;
    home_hdr.tag = tag;
  endfunction

  function automatic core_req_op_e owner_op(input msg_type_e msg_type);
    case (msg_type)
      MSG_GETS: owner_op = REQ_RDS;
      MSG_UPG:  owner_op = REQ_UPG;
      default:  owner_op = REQ_RDX;
    endcase
  endfunction

  function automatic logic grant_fits(input msg_type_e msg_type, input grant_e grant);
    if (msg_type == MSG_GETS) grant_fits = (grant == GRANT_S) || (grant == GRANT_E);
    else grant_fits = (grant == GRANT_E) || (grant == GRANT_M);
  endfunction

  // the window a retry is drawn from, as the checkers expect it
  function automatic logic [DELAY_W-1:0] retry_window(
      input logic [7:0] base, input logic [ATTEMPT_W-1:0] attempt, input logic escalated);
    logic [8+(1<<ATTEMPT_W)-1:0] scaled;
    scaled = (8 + (1 << ATTEMPT_W))'(base) << (attempt - 1'b1);
    if (escalated) retry_window = DELAY_W'(base);
    else if (scaled > (8 + (1 << ATTEMPT_W))'(BACKOFF_CAP)) retry_window = DELAY_W'(BACKOFF_CAP);
    else retry_window = DELAY_W'(scaled);
    if (retry_window == '0) retry_window = DELAY_W'(1);
  endfunction

  function automatic logic [NUM_RAC-1:0] rac_hot(input rac_idx_t r);
    rac_hot = NUM_RAC'(1) << r;
  endfunction

endpackage
