package bd_trk_pkg;
  import bd_pkg::*;

  // wait-list slots: tracker entries first, then forward entries
  localparam int NUM_SLOTS = NUM_TRK + NUM_FWD;
  localparam int TIMER_W = 3;
  localparam logic [TIMER_W-1:0] RETRY_DELAY = 3'd7;
  // releases kept per bank for requests whose lookup saw the lock just before it went
  localparam int HISTORY = 4;

  typedef enum logic [3:0] {
    TRK_IDLE = 4'd0,
    TRK_QUEUED = 4'd1,
    TRK_WAIT_LINE = 4'd2,
    TRK_WAIT_WBB = 4'd3,
    TRK_WAIT_RETRY = 4'd4,
    TRK_REPLAY = 4'd5,
    TRK_SNOOP = 4'd6,
    TRK_SNP_OFFER = 4'd7,
    TRK_SNP_DONE = 4'd8,
    TRK_MISS = 4'd9,
    TRK_MERGED = 4'd10,
    TRK_GRANTED = 4'd11
  } trk_state_e;

  typedef enum logic [2:0] {
    VIC_NONE  = 3'd0,
    VIC_SNOOP = 3'd1,
    VIC_EVICT = 3'd2,
    VIC_OFFER = 3'd3,
    VIC_WAIT  = 3'd4,
    VIC_RETRY = 3'd5
  } vic_state_e;

  // line address bits above the bank bits
  typedef logic [LINE_ADDR_W-1:BANK_W] line_above_t;

  typedef struct packed {
    trk_state_e state;
    vic_state_e vstate;
    core_req_op_e op;
    line_addr_t addr;
    bank_t bank;
    way_t way;
    msg_type_e msg_type;
    logic reserved;
    logic release_main;
    line_addr_t rel_addr;
    way_t rel_way;
    logic rel_fill_wait;
    trk_idx_t rel_fill_rac;
    logic release_victim;
    line_addr_t victim_addr;
    way_t victim_way;
    core_vec_t pending;
    core_vec_t unsent;
    core_vec_t snooped;
    core_snp_op_e snp_op;
    logic snp_victim;
    logic has_data;
    logic dirty;
    logic poison;
    trk_idx_t merge_owner;
    logic aged;
    logic [TIMER_W-1:0] timer;
  } trk_entry_t;

  typedef struct packed {
    logic alloc;
    core_req_op_e alloc_op;
    line_addr_t alloc_addr;
    logic evt_hit;
    bank_evt_t evt;
    logic wait_take;
    logic wbb_take;
    logic merge_closed;
    logic fill_merged;
    way_t fill_way;
    logic grant_ack;
    trk_idx_t ack_fill_rac;
    logic handoff;
    logic release_main_done;
    logic rel_fill_done;
    way_t rel_fill_way;
    logic release_victim_done;
    logic wbb_wake;
    logic replay_load;
    logic replay_back;
    logic done_load;
    logic done_sent;
    logic done_back;
    core_vec_t snp_load;
    core_vec_t snp_count;
    logic data_write;
    logic data_poison;
  } trk_entry_ctl_t;

  function automatic logic is_wbb_wait(input trk_idx_t trk, input trk_idx_t owner,
                                       input logic owner_is_fwd);
    is_wbb_wait = (owner == trk) && !owner_is_fwd;
  endfunction

  function automatic logic is_fwd_final(input fwd_result_e result);
    is_fwd_final = (result == FWDR_DATA) || (result == FWDR_NOT_HELD) ||
        (result == FWDR_WBB) || (result == FWDR_ILLEGAL);
  endfunction

  // the entry holds its request's line: snooping, missing or granted
  function automatic logic holds_line(input trk_state_e state);
    holds_line = (state == TRK_SNOOP) || (state == TRK_SNP_OFFER) || (state == TRK_SNP_DONE) ||
        (state == TRK_MISS) || (state == TRK_GRANTED);
  endfunction

  function automatic line_addr_t snoop_addr(input logic snp_victim, input line_addr_t victim_addr,
                                            input line_addr_t addr);
    snoop_addr = snp_victim ? victim_addr : addr;
  endfunction

  function automatic logic holds_victim(input vic_state_e vstate, input logic release_victim);
    holds_victim = release_victim || (vstate != VIC_NONE);
  endfunction

  // lowest set bit, found by a tree of pairs so that the depth grows with log2 of the width
  function automatic logic [TRK_W-1:0] first_index(input logic [NUM_TRK-1:0] vector);
    logic [NUM_TRK-1:0] any;
    logic [  TRK_W-1:0] index[NUM_TRK];
    any = vector;
    for (int i = 0; i < NUM_TRK; i++) index[i] = '0;
    for (int level = 0; level < TRK_W; level++) begin
      for (int i = 0; i < (NUM_TRK >> (level + 1)); i++) begin
        index[i] = any[2*i] ? index[2*i] : (index[2*i+1] | (TRK_W'(1) << level));
        any[i]   = any[2*i] || any[2*i+1];
      end
    end
    first_index = any[0] ? index[0] : '0;
  endfunction

endpackage
