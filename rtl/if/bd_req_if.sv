// core request, ingress to a bank
interface bd_req_if;
  import bd_pkg::*;
  logic valid;
  logic ready;
  core_req_t req;
  modport src(output valid, output req, input ready);
  modport dst(input valid, input req, output ready);
endinterface
