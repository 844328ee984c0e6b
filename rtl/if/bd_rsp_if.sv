// core response buffer: reserve a line, write it, or give the reservation back
interface bd_rsp_if;
  import bd_pkg::*;
  core_vec_t rsp_full;
  logic rsv_valid;
  core_t rsv_core;
  logic rsv_grant;
  logic [RSP_SLOT_W-1:0] rsv_slot;
  logic wr_valid;
  core_t wr_core;
  logic [RSP_SLOT_W-1:0] wr_slot;
  rsp_line_t wr_line;
  logic cancel_valid;
  core_t cancel_core;
  logic [RSP_SLOT_W-1:0] cancel_slot;
  modport writer(
      input rsp_full,
      output rsv_valid,
      output rsv_core,
      input rsv_grant,
      input rsv_slot,
      output wr_valid,
      output wr_core,
      output wr_slot,
      output wr_line,
      output cancel_valid,
      output cancel_core,
      output cancel_slot
  );
  modport egress(
      output rsp_full,
      input rsv_valid,
      input rsv_core,
      output rsv_grant,
      output rsv_slot,
      input wr_valid,
      input wr_core,
      input wr_slot,
      input wr_line,
      input cancel_valid,
      input cancel_core,
      input cancel_slot
  );
endinterface
