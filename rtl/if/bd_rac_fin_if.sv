// fill engine progress, and the tags it keeps for fills that have left
interface bd_rac_fin_if;
  import bd_pkg::*;
  logic [NUM_RAC-1:0] active;
  logic [NUM_RAC-1:0] busy;
  logic [NUM_RAC-1:0][GEN_W-1:0] gen;
  logic [NUM_RAC-1:0][ATTEMPT_W-1:0] attempt;
  line_addr_t [NUM_RAC-1:0] addr;
  logic own_go;
  logic [NUM_RAC-1:0] own_hot;
  logic direct_go;
  logic fill_fire;
  logic [NUM_RAC-1:0] fill_hot;
  modport fill(
      output active,
      output busy,
      output gen,
      output attempt,
      output addr,
      output own_go,
      output own_hot,
      output direct_go,
      output fill_fire,
      output fill_hot
  );
  modport user(
      input active,
      input busy,
      input gen,
      input attempt,
      input addr,
      input own_go,
      input own_hot,
      input direct_go,
      input fill_fire,
      input fill_hot
  );
endinterface
