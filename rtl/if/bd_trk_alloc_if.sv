// tracker entries claimed by accepted requests, and the entries' status
interface bd_trk_alloc_if;
  import bd_pkg::*;
  logic [NUM_CORES-1:0] valid;
  core_req_t [NUM_CORES-1:0] req;
  logic [NUM_TRK-1:0] busy;
  logic [NUM_TRK-1:0] await_ack;
  logic [NUM_TRK-1:0] rel_main;
  line_addr_t [NUM_TRK-1:0] rel_addr;
  core_vec_t given_back;
  modport ingress(
      output valid,
      output req,
      input busy,
      input await_ack,
      input rel_main,
      input rel_addr,
      input given_back
  );
  modport trk(
      output busy,
      output await_ack,
      output rel_main,
      output rel_addr,
      output given_back,
      input valid,
      input req
  );
endinterface
