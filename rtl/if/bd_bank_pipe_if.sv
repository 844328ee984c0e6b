// bank pipeline: the P1 front hands a looked-up pass to the P2 to P4 back
interface bd_bank_pipe_if;
  import bd_pkg::*;

  typedef tag_t [NUM_WAYS-1:0] tag_set_t;
  typedef dir_entry_t [NUM_WAYS-1:0] dir_set_t;

  // P2 pass, registered by the front
  logic p2_valid;
  pass_t p2_pass;
  logic p2_rsv;
  logic [RSP_SLOT_W-1:0] p2_slot;
  logic p2_grant;
  logic [RSP_SLOT_W-1:0] p2_grant_slot;
  logic p2_dead;
  tag_set_t p2_tags;
  dir_set_t p2_dir;
  logic p2_hit;
  way_t p2_hit_way;
  dir_entry_t p2_hit_entry;
  logic p2_victim_found;
  way_t p2_victim_way;
  dir_entry_t p2_victim_entry;
  line_addr_t p2_victim_addr;
  dir_entry_t p2_way_entry;
  logic p2_way_tag_match;
  line_addr_t p2_way_addr;
  logic p2_trk_hit;
  trk_idx_t p2_trk_owner;
  logic p2_trk_remote;
  logic p2_trk_mergeable;
  logic p2_fwd_hit;
  fwd_idx_t p2_fwd_owner;
  logic p2_wbb_hit;
  wbb_idx_t p2_wbb_idx;

  // P2 updates, bypassed into P1 and written to the arrays
  logic dir_wr;
  dir_set_t dir_next;
  logic tag_wr;
  tag_set_t tags_next;
  logic tag_wr_slot;
  set_t tag_wr_set;
  tag_set_t tag_wr_tags;
  logic lru_touch;
  way_t lru_way;
  logic data_wr;
  way_t data_way;

  // sets still in the back, for the P1 hazard hold
  logic p3_valid;
  set_t p3_set;
  logic p4_valid;
  set_t p4_set;

  // poison update source
  logic poison_valid;
  pass_t poison_pass;
  logic poison_take;
  logic poison_kill;

  modport front(
      output p2_valid,
      output p2_pass,
      output p2_rsv,
      output p2_slot,
      output p2_grant,
      output p2_grant_slot,
      output p2_dead,
      output p2_tags,
      output p2_dir,
      output p2_hit,
      output p2_hit_way,
      output p2_hit_entry,
      output p2_victim_found,
      output p2_victim_way,
      output p2_victim_entry,
      output p2_victim_addr,
      output p2_way_entry,
      output p2_way_tag_match,
      output p2_way_addr,
      output p2_trk_hit,
      output p2_trk_owner,
      output p2_trk_remote,
      output p2_trk_mergeable,
      output p2_fwd_hit,
      output p2_fwd_owner,
      output p2_wbb_hit,
      output p2_wbb_idx,
      input dir_wr,
      input dir_next,
      input tag_wr,
      input tags_next,
      input tag_wr_slot,
      input tag_wr_set,
      input tag_wr_tags,
      input lru_touch,
      input lru_way,
      input data_wr,
      input data_way,
      input p3_valid,
      input p3_set,
      input p4_valid,
      input p4_set,
      input poison_valid,
      input poison_pass,
      output poison_take,
      input poison_kill
  );

  modport back(
      input p2_valid,
      input p2_pass,
      input p2_rsv,
      input p2_slot,
      input p2_grant,
      input p2_grant_slot,
      input p2_dead,
      input p2_tags,
      input p2_dir,
      input p2_hit,
      input p2_hit_way,
      input p2_hit_entry,
      input p2_victim_found,
      input p2_victim_way,
      input p2_victim_entry,
      input p2_victim_addr,
      input p2_way_entry,
      input p2_way_tag_match,
      input p2_way_addr,
      input p2_trk_hit,
      input p2_trk_owner,
      input p2_trk_remote,
      input p2_trk_mergeable,
      input p2_fwd_hit,
      input p2_fwd_owner,
      input p2_wbb_hit,
      input p2_wbb_idx,
      output dir_wr,
      output dir_next,
      output tag_wr,
      output tags_next,
      output tag_wr_slot,
      output tag_wr_set,
      output tag_wr_tags,
      output lru_touch,
      output lru_way,
      output data_wr,
      output data_way,
      output p3_valid,
      output p3_set,
      output p4_valid,
      output p4_set,
      output poison_valid,
      output poison_pass,
      input poison_take,
      output poison_kill
  );
endinterface
