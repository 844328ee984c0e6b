module bd_trk_srsp
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // each entry is passed whole and only its snoop and grant fields are read here
    input trk_entry_t entries[NUM_TRK],
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_CORES-1:0] srsp_valid,
    input srsp_line_t srsp[NUM_CORES],
    output logic [NUM_CORES-1:0] srsp_ready,
    input logic [NUM_CORES-1:0] slot_valid,
    input trk_idx_t slot_entry[NUM_CORES],
    output core_vec_t snp_count[NUM_TRK],
    input logic [NUM_TRK-1:0] served,
    output logic [NUM_TRK-1:0] grant_ack,
    output logic ram_wen,
    output trk_idx_t ram_waddr,
    output line_t ram_wdata,
    output logic ram_poison,
    output logic err_valid,
    output err_rec_t err_rec
);

  logic [NUM_CORES-1:0] is_snp;
  logic [NUM_CORES-1:0] is_data;
  logic [NUM_CORES-1:0] is_gack;
  logic [NUM_CORES-1:0] gack_wait;
  logic [NUM_CORES-1:0] gack_line;
  logic [NUM_CORES-1:0] gack_open;
  logic [NUM_CORES-1:0] gack_ok;
  logic [NUM_CORES-1:0] gack_bad;
  logic [NUM_CORES-1:0] fire;
  trk_idx_t gack_entry[NUM_CORES];

  logic [NUM_CORES-1:0] check_req;
  logic [NUM_CORES-1:0] check_gnt;
  core_t check_core;
  logic check_valid;
  trk_idx_t check_entry;
  line_addr_t check_target;
  logic check_expected;
  logic check_ok;
  logic check_bad;

  logic [NUM_CORES-1:0] err_pending_q;
  err_rec_t err_q[NUM_CORES];
  logic [NUM_CORES-1:0] err_gnt;
  core_t err_idx;
  logic err_any;

  // GrantAcks, checked per core against the core's own entries
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      is_snp[c] = (srsp[c].op == SRSP_SNPACK) || (srsp[c].op == SRSP_SNPACKDATA);
      is_data[c] = srsp[c].op == SRSP_SNPACKDATA;
      is_gack[c] = srsp[c].op == SRSP_GRANTACK;

      gack_entry[c] = {core_t'(c), srsp[c].id};
      gack_line[c] = entries[gack_entry[c]].addr == srsp[c].addr;
      gack_open[c] = (entries[gack_entry[c]].state == TRK_GRANTED) ||
          ((entries[gack_entry[c]].state inside {TRK_MISS, TRK_MERGED}) &&
           served[gack_entry[c]]);
      gack_ok[c] = gack_open[c] && gack_line[c] && !entries[gack_entry[c]].release_main &&
          !entries[gack_entry[c]].release_victim;

      // The entry frees when its GrantAck is taken, so the GrantAck waits while the
      // entry's last release record or its victim lock is still being handed on. One
      // before the RAC has written the entry's line answers no grant and is reported.
      gack_wait[c] = srsp_valid[c] && is_gack[c] && gack_line[c] && gack_open[c] && !gack_ok[c];
      gack_bad[c] = srsp_valid[c] && is_gack[c] && !gack_ok[c] && !gack_wait[c];
    end
  end

  // Snoop responses are checked one a cycle, which keeps the read of the tagged
  // entry to one. A core is picked only with its error slot free, so that its
  // ready does not wait for the check.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      check_req[c] = srsp_valid[c] && is_snp[c] && !err_pending_q[c];
    end
  end

  bd_rr_arb #(
      .N(NUM_CORES)
  ) u_check_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(check_req),
      .advance(check_valid),
      .gnt(check_gnt),
      .gnt_idx(check_core),
      .gnt_valid(check_valid)
  );

  always_comb begin
    check_entry = srsp[check_core].tag[TRK_W-1:0];
    check_target = '0;
    check_expected = 1'b0;
    for (int e = 0; e < NUM_TRK; e++) begin
      if (check_entry == trk_idx_t'(e)) begin
        check_target = check_target |
            snoop_addr(entries[e].snp_victim, entries[e].victim_addr, entries[e].addr);
        check_expected = check_expected || (entries[e].pending[check_core] &&
                                            !entries[e].unsent[check_core]);
      end
    end
    check_ok = check_valid && !srsp[check_core].tag[SNP_TAG_FWD_BIT] && check_expected &&
        !(slot_valid[check_core] && slot_entry[check_core] == check_entry) &&
        srsp[check_core].addr == check_target;
    check_bad = check_valid && !check_ok;
  end

  // a GrantAck waits only for its entry's grant or for its core's error slot
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (srsp_valid[c] && is_snp[c]) srsp_ready[c] = check_gnt[c];
      else srsp_ready[c] = (!gack_bad[c] || !err_pending_q[c]) && !gack_wait[c];
      fire[c] = srsp_valid[c] && srsp_ready[c];
    end
  end

  assign ram_wen = check_ok && is_data[check_core];
  assign ram_waddr = check_entry;
  assign ram_wdata = srsp[check_core].data;
  assign ram_poison = |srsp[check_core].poison;

  // effects on the entries
  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      grant_ack[e] = 1'b0;
      for (int c = 0; c < NUM_CORES; c++) begin
        snp_count[e][c] = check_ok && check_gnt[c] && (check_entry == trk_idx_t'(e));
        if (fire[c] && is_gack[c] && gack_ok[c] && gack_entry[c] == trk_idx_t'(e))
          grant_ack[e] = 1'b1;
      end
    end
  end

  // responses that do not count are reported, one record per core held until logged
  bd_rr_arb #(
      .N(NUM_CORES)
  ) u_err_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(err_pending_q),
      .advance(err_any),
      .gnt(err_gnt),
      .gnt_idx(err_idx),
      .gnt_valid(err_any)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_pending_q <= '0;
      for (int c = 0; c < NUM_CORES; c++) err_q[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if ((check_bad && check_gnt[c]) || (fire[c] && gack_bad[c])) begin
          err_pending_q[c] <= 1'b1;
          err_q[c].syndrome <= is_gack[c] ? SYN_GRANTACK_NONE : SYN_SNP_NOT_PENDING;
          err_q[c].source <= ERR_SRC_TRACKER;
          err_q[c].msg_type <= 5'(srsp[c].op);
          err_q[c].src_node <= '0;
          err_q[c].core <= core_t'(c);
          err_q[c].addr <= srsp[c].addr;
        end else if (err_gnt[c]) begin
          err_pending_q[c] <= 1'b0;
        end
      end
    end
  end

  assign err_valid = err_any;
  assign err_rec   = err_q[err_idx];

endmodule
