// wake-ups and status between the tracker, RAC, forward handler and write-back buffer
interface bd_wake_if;
  import bd_pkg::*;
  logic [NUM_FWD-1:0] fwd_wake;
  logic wbb_retire;
  line_addr_t wbb_retire_addr;
  logic [NUM_RAC-1:0] rac_filling;
  logic [NUM_TRK-1:0] rac_served;
  logic [NUM_RAC-1:0] rac_merge_closed;
  modport trk(
      output fwd_wake,
      input wbb_retire,
      input wbb_retire_addr,
      input rac_filling,
      input rac_served,
      input rac_merge_closed
  );
  modport fwd_h(input fwd_wake);
  modport wbb(output wbb_retire, output wbb_retire_addr);
  modport rac(output rac_filling, output rac_served, output rac_merge_closed);
endinterface
