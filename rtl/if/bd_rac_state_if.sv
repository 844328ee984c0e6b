// request side of every RAC entry, read by the answer checks and the fill engine
interface bd_rac_state_if;
  import bd_pkg::*;
  import bd_rac_pkg::*;
  rac_state_e st[NUM_RAC];
  logic [NUM_RAC-1:0][GEN_W-1:0] gen;
  logic [NUM_RAC-1:0][ATTEMPT_W-1:0] attempt;
  logic [NUM_RAC-1:0] esc;
  line_addr_t [NUM_RAC-1:0] addr;
  msg_type_e [NUM_RAC-1:0] msg_type;
  way_t [NUM_RAC-1:0] way;
  logic [NUM_RAC-1:0] victim_out;
  grant_e [NUM_RAC-1:0] grant;
  logic [NUM_RAC-1:0] has_data;
  modport req(
      output st,
      output gen,
      output attempt,
      output esc,
      output addr,
      output msg_type,
      output way,
      output victim_out,
      output grant,
      output has_data
  );
  modport view(
      input st,
      input gen,
      input attempt,
      input esc,
      input addr,
      input msg_type,
      input way,
      input victim_out,
      input grant,
      input has_data
  );
endinterface
