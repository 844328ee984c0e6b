module bd_rac_check
  import bd_pkg::*;
  import bd_rac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bd_fab_rx_if.dst dat_port,
    bd_fab_rx_if.dst rsp_in,
    bd_fab_rx_if.dst dat_in,
    bd_rac_state_if.view state,
    bd_rac_fin_if.user fin,
    bd_rac_ans_if.check ans,
    bd_err_if.src err_dat,
    bd_err_if.src err_rsp
);

  // per-entry comparisons, selected by the tag's entry
  logic [NUM_RAC-1:0] live;
  logic [NUM_RAC-1:0] waiting;
  logic [NUM_RAC-1:0] upgrade;
  logic [NUM_RAC-1:0] ready;
  logic [NUM_RAC-1:0] port_hot;
  logic [NUM_RAC-1:0] dat_known;
  logic [NUM_RAC-1:0] dat_tag_ok;
  logic [NUM_RAC-1:0] dat_addr_ok;
  logic [NUM_RAC-1:0] dat_fits;
  logic [NUM_RAC-1:0] rsp_hot;
  logic [NUM_RAC-1:0] rsp_known;
  logic [NUM_RAC-1:0] rsp_tag_ok;
  logic [NUM_RAC-1:0] rsp_addr_ok;
  logic rsp_nack;
  logic rsp_grant;
  syndrome_e rsp_syn;

  assign port_hot = rac_hot(dat_port.hdr.tag.entry);
  assign rsp_hot  = rac_hot(rsp_in.hdr.tag.entry);

  always_comb begin
    for (int r = 0; r < NUM_RAC; r++) begin
      live[r] = state.st[r] != R_IDLE;
      waiting[r] = state.st[r] == R_WAIT;
      upgrade[r] = state.msg_type[r] == MSG_UPG;
      ready[r] = state.victim_out[r] && !fin.active[r];

      dat_known[r] = live[r] || fin.active[r];
      dat_tag_ok[r] = live[r] ?
          (dat_port.hdr.tag.gen == state.gen[r] && dat_port.hdr.tag.attempt == state.attempt[r]) :
          (dat_port.hdr.tag.gen == fin.gen[r] && dat_port.hdr.tag.attempt == fin.attempt[r]);
      dat_addr_ok[r] = dat_port.hdr.addr == (live[r] ? state.addr[r] : fin.addr[r]);
      dat_fits[r] = grant_fits(state.msg_type[r], dat_port.hdr.grant);

      rsp_known[r] = live[r] || fin.active[r];
      rsp_tag_ok[r] = live[r] ?
          (rsp_in.hdr.tag.gen == state.gen[r] && rsp_in.hdr.tag.attempt == state.attempt[r]) :
          (rsp_in.hdr.tag.gen == fin.gen[r] && rsp_in.hdr.tag.attempt == fin.attempt[r]);
      rsp_addr_ok[r] = rsp_in.hdr.addr == (live[r] ? state.addr[r] : fin.addr[r]);
    end
  end

  // Data: checked in the cycle it is on the port, acted on from the fabric-in
  // register in the next. An answer for the same entry taken in between makes
  // it unexpected, because the entry has moved on.
  syndrome_e port_syn;
  logic port_ready;
  logic port_clash;
  logic dat_take;
  syndrome_e dat_syn_q;
  logic [NUM_RAC-1:0] dat_hot_q;
  logic dat_ready_q;
  logic dat_clash_q;
  syndrome_e dat_syn;

  always_comb begin
    if ((dat_known & port_hot) == '0) port_syn = SYN_NO_ENTRY;
    else if ((dat_tag_ok & port_hot) == '0) port_syn = SYN_STALE_TAG;
    else if ((dat_addr_ok & port_hot) == '0) port_syn = SYN_ADDR_MISMATCH;
    else if ((waiting & port_hot) == '0 || dat_port.hdr.msg_type != MSG_DATA)
      port_syn = SYN_UNEXPECTED;
    else if ((dat_fits & port_hot) == '0) port_syn = SYN_UNEXPECTED;
    else port_syn = SYN_NONE;
  end

  assign port_ready = (ready & port_hot) != '0;
  assign port_clash = (dat_take && ans.dat_hot == port_hot) ||
      ((rsp_nack || rsp_grant) && rsp_hot == port_hot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dat_syn_q   <= SYN_NONE;
      dat_hot_q   <= '0;
      dat_ready_q <= 1'b0;
      dat_clash_q <= 1'b0;
    end else if (dat_port.valid) begin
      dat_syn_q   <= port_syn;
      dat_hot_q   <= port_hot;
      dat_ready_q <= port_ready;
      dat_clash_q <= port_clash;
    end
  end

  assign dat_syn = dat_clash_q ? SYN_UNEXPECTED : dat_syn_q;
  assign dat_take = dat_in.valid && (dat_syn == SYN_NONE);
  assign dat_port.ready = 1'b1;
  assign dat_in.ready = 1'b1;

  assign ans.dat_take = dat_take;
  assign ans.dat_r = dat_in.hdr.tag.entry;
  assign ans.dat_hot = dat_hot_q;
  assign ans.dat_grant = dat_in.hdr.grant;
  assign ans.dat_data = dat_in.data;
  assign ans.dat_poison = dat_in.poison;
  assign ans.dat_fast = dat_ready_q;
  assign ans.dat_port_valid = dat_port.valid;
  assign ans.dat_port_core = dat_port.hdr.tag.entry[RAC_W-1-:CORE_W];

  // response port
  always_comb begin
    if ((rsp_known & rsp_hot) == '0) rsp_syn = SYN_NO_ENTRY;
    else if ((rsp_tag_ok & rsp_hot) == '0) rsp_syn = SYN_STALE_TAG;
    else if ((rsp_addr_ok & rsp_hot) == '0) rsp_syn = SYN_ADDR_MISMATCH;
    else if ((waiting & rsp_hot) == '0 || (dat_take && dat_hot_q == rsp_hot))
      rsp_syn = SYN_UNEXPECTED;
    else if (rsp_in.hdr.msg_type == MSG_NACK) rsp_syn = SYN_NONE;
    else if (rsp_in.hdr.msg_type == MSG_GRANTX && (upgrade & rsp_hot) != '0) rsp_syn = SYN_NONE;
    else rsp_syn = SYN_UNEXPECTED;
  end

  assign rsp_nack = rsp_in.valid && (rsp_syn == SYN_NONE) && (rsp_in.hdr.msg_type == MSG_NACK);
  assign rsp_grant = rsp_in.valid && (rsp_syn == SYN_NONE) && (rsp_in.hdr.msg_type == MSG_GRANTX);
  assign rsp_in.ready = 1'b1;

  assign ans.rsp_nack = rsp_nack;
  assign ans.rsp_grant = rsp_grant;
  assign ans.rsp_hot = rsp_hot;

  // error reports, one register per port, so a burst on both ports is counted whole
  logic dat_bad;
  logic rsp_bad;

  assign dat_bad = dat_in.valid && (dat_syn != SYN_NONE);
  assign rsp_bad = rsp_in.valid && (rsp_syn != SYN_NONE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_dat.valid <= 1'b0;
      err_rsp.valid <= 1'b0;
    end else begin
      err_dat.valid <= dat_bad;
      err_rsp.valid <= rsp_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (dat_bad) begin
      err_dat.rec <= '0;
      err_dat.rec.syndrome <= dat_syn;
      err_dat.rec.source <= ERR_SRC_RAC;
      err_dat.rec.msg_type <= dat_in.hdr.msg_type;
      err_dat.rec.src_node <= dat_in.hdr.src;
      err_dat.rec.core <= dat_in.hdr.tag.entry[RAC_W-1-:CORE_W];
      err_dat.rec.addr <= dat_in.hdr.addr;
    end
    if (rsp_bad) begin
      err_rsp.rec <= '0;
      err_rsp.rec.syndrome <= rsp_syn;
      err_rsp.rec.source <= ERR_SRC_RAC;
      err_rsp.rec.msg_type <= rsp_in.hdr.msg_type;
      err_rsp.rec.src_node <= rsp_in.hdr.src;
      err_rsp.rec.core <= rsp_in.hdr.tag.entry[RAC_W-1-:CORE_W];
      err_rsp.rec.addr <= rsp_in.hdr.addr;
    end
  end

endmodule
