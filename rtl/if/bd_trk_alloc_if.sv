// tracker entries claimed by accepted requests, and the entries' status
interface bd_trk_alloc_if;
  import bd_pkg::*;
  logic [NUM_CORES-1:0] valid;
  core_req_t [NUM_CORES-1:0] req;
  logic [NUM_TRK-1:0] busy;
  logic [NUM_TRK-1:0] await_ack;
  modport ingress(output valid, output req, input busy, input await_ack);
  modport trk(input valid, input req, output busy, output await_ack);
endinterface
