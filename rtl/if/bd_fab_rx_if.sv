// inbound fabric message that passed the port checks
interface bd_fab_rx_if;
  import bd_pkg::*;
  logic valid;
  logic ready;
  fab_hdr_t hdr;
  line_t data;
  logic poison;
  modport src(output valid, output hdr, output data, output poison, input ready);
  modport dst(input valid, input hdr, input data, input poison, output ready);
endinterface
