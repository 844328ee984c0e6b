// core request, ingress to a bank; cancel voids the request taken in the cycle before
interface bd_req_if;
  import bd_pkg::*;
  logic valid;
  logic ready;
  core_req_t req;
  logic cancel;
  modport src(output valid, output req, output cancel, input ready);
  modport dst(input valid, input req, input cancel, output ready);
endinterface
