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
    input srsp_ctl_t srsp[NUM_CORES],
    output logic [NUM_CORES-1:0] srsp_ready,
    input logic [NUM_CORES-1:0] slot_valid,
    input trk_idx_t slot_entry[NUM_CORES],
    output core_vec_t snp_count[NUM_TRK],
    input logic [NUM_TRK-1:0] served,
    output logic [NUM_TRK-1:0] grant_ack,
    output logic data_write,
    output trk_idx_t data_entry,
    output core_t data_core,
    output logic data_poison,
    output logic err_valid,
    output err_rec_t err_rec
);

  // intake registers, one message per core
  logic [NUM_CORES-1:0] in_valid_q;
  srsp_ctl_t in_q[NUM_CORES];
  logic [NUM_CORES-1:0] leave;
  logic [NUM_CORES-1:0] take;

  logic [NUM_CORES-1:0] is_snp;
  logic [NUM_CORES-1:0] is_data;
  logic [NUM_CORES-1:0] is_gack;
  logic [NUM_CORES-1:0] gack_ok;
  logic [NUM_CORES-1:0] gack_wait;
  logic [NUM_CORES-1:0] gack_bad;
  logic [NUM_TRK-1:0] ack_held;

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

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      is_snp[c]  = (in_q[c].op == SRSP_SNPACK) || (in_q[c].op == SRSP_SNPACKDATA);
      is_data[c] = in_q[c].op == SRSP_SNPACKDATA;
      is_gack[c] = in_q[c].op == SRSP_GRANTACK;
    end
  end

  // GrantAcks, each compared with every entry of its core and picked by ID after
  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      core_t core;
      logic  named;
      logic  line;
      logic  open;
      logic  clear;
      core = core_t'(e / (1 << TXN_ID_W));
      named = in_valid_q[core] && is_gack[core] && (in_q[core].id == txn_id_t'(e));
      line = entries[e].addr == in_q[core].addr;
      open = (entries[e].state == TRK_GRANTED) ||
          ((entries[e].state inside {TRK_MISS, TRK_MERGED}) && served[e]);
      clear = !entries[e].release_main && !entries[e].release_victim;
      grant_ack[e] = named && line && open && clear;
      ack_held[e] = named && line && open && !clear;
    end
  end

  // The entry frees when its GrantAck is taken, so the GrantAck waits while the
  // entry's last release record or its victim lock is still being handed on. One
  // before the RAC has written the entry's line answers no grant and is reported.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      gack_ok[c]   = 1'b0;
      gack_wait[c] = 1'b0;
      for (int i = 0; i < (1 << TXN_ID_W); i++) begin
        if (grant_ack[{core_t'(c), txn_id_t'(i)}]) gack_ok[c] = 1'b1;
        if (ack_held[{core_t'(c), txn_id_t'(i)}]) gack_wait[c] = 1'b1;
      end
      gack_bad[c] = in_valid_q[c] && is_gack[c] && !gack_ok[c] && !gack_wait[c];
    end
  end

  // Snoop responses are checked one a cycle, which keeps the read of the tagged
  // entry to one. A core is picked only with its error slot free, so that the
  // check never waits for the log.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      check_req[c] = in_valid_q[c] && is_snp[c] && !err_pending_q[c];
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
    check_entry = in_q[check_core].tag[TRK_W-1:0];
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
    check_ok = check_valid && !in_q[check_core].tag[SNP_TAG_FWD_BIT] && check_expected &&
        !(slot_valid[check_core] && slot_entry[check_core] == check_entry) &&
        in_q[check_core].addr == check_target;
    check_bad = check_valid && !check_ok;
  end

  // A message leaves when it is checked, taken or reported. Whether it leaves
  // comes from registers only, so the port's ready does not wait for the port.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (is_snp[c]) leave[c] = in_valid_q[c] && check_gnt[c];
      else leave[c] = in_valid_q[c] && (!gack_bad[c] || !err_pending_q[c]) && !gack_wait[c];
      srsp_ready[c] = !in_valid_q[c] || leave[c];
      take[c] = srsp_valid[c] && srsp_ready[c];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!rst_n) begin
        in_valid_q[c] <= 1'b0;
        in_q[c] <= '0;
      end else if (take[c]) begin
        in_valid_q[c] <= 1'b1;
        in_q[c] <= srsp[c];
      end else if (leave[c]) begin
        in_valid_q[c] <= 1'b0;
      end
    end
  end

  // effects on the entries
  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        snp_count[e][c] = check_ok && check_gnt[c] && (check_entry == trk_idx_t'(e));
      end
    end
  end

  // the snoop data buffer writes the line it took with the response
  assign data_write  = check_ok && is_data[check_core];
  assign data_entry  = check_entry;
  assign data_core   = check_core;
  assign data_poison = |in_q[check_core].poison;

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
        if ((check_bad && check_gnt[c]) || (leave[c] && gack_bad[c])) begin
          err_pending_q[c] <= 1'b1;
          err_q[c].syndrome <= is_gack[c] ? SYN_GRANTACK_NONE : SYN_SNP_NOT_PENDING;
          err_q[c].source <= ERR_SRC_TRACKER;
          err_q[c].msg_type <= 5'(in_q[c].op);
          err_q[c].src_node <= '0;
          err_q[c].core <= core_t'(c);
          err_q[c].addr <= in_q[c].addr;
        end else if (err_gnt[c]) begin
          err_pending_q[c] <= 1'b0;
        end
      end
    end
  end

  assign err_valid = err_any;
  assign err_rec   = err_q[err_idx];

endmodule
