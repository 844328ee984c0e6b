// P1 line-lock and write-back buffer lookup, answered in the same cycle
interface bd_lookup_if;
  import bd_pkg::*;
  logic valid;
  line_addr_t addr;
  // the pass entering P1 at the next edge, for the tracker's own copy
  logic p1_load;
  line_addr_t p1_next_addr;
  logic p1_next_valid;
  logic trk_hit;
  trk_idx_t trk_owner;
  logic trk_remote;
  logic trk_mergeable;
  logic [NUM_WAYS-1:0] trk_locked_ways;
  logic fwd_hit;
  fwd_idx_t fwd_owner;
  logic [NUM_WAYS-1:0] fwd_locked_ways;
  logic wbb_hit;
  wbb_idx_t wbb_idx;
  modport bank(
      output valid,
      output addr,
      output p1_load,
      output p1_next_addr,
      output p1_next_valid,
      input trk_hit,
      input trk_owner,
      input trk_remote,
      input trk_mergeable,
      input trk_locked_ways,
      input fwd_hit,
      input fwd_owner,
      input fwd_locked_ways,
      input wbb_hit,
      input wbb_idx
  );
  modport trk(
      input p1_load,
      input p1_next_addr,
      input p1_next_valid,
      output trk_hit,
      output trk_owner,
      output trk_remote,
      output trk_mergeable,
      output trk_locked_ways
  );
  modport fwd(input valid, input addr, output fwd_hit, output fwd_owner, output fwd_locked_ways);
  modport wbb(input valid, input addr, output wbb_hit, output wbb_idx);
endinterface
