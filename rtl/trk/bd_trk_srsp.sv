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
  logic [NUM_CORES-1:0] snp_ok;
  logic [NUM_CORES-1:0] gack_ok;
  logic [NUM_CORES-1:0] bad;
  logic [NUM_CORES-1:0] wants_write;
  logic [NUM_CORES-1:0] fire;
  trk_idx_t snp_entry[NUM_CORES];
  trk_idx_t gack_entry[NUM_CORES];

  logic [NUM_CORES-1:0] write_gnt;
  core_t write_idx;
  logic write_valid;

  logic [NUM_CORES-1:0] err_pending_q;
  err_rec_t err_q[NUM_CORES];
  logic [NUM_CORES-1:0] err_gnt;
  core_t err_idx;
  logic err_any;

  // checks per core
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      trk_idx_t   e;
      line_addr_t target;
      is_snp[c] = (srsp[c].op == SRSP_SNPACK) || (srsp[c].op == SRSP_SNPACKDATA);
      is_data[c] = srsp[c].op == SRSP_SNPACKDATA;
      is_gack[c] = srsp[c].op == SRSP_GRANTACK;

      e = srsp[c].tag[TRK_W-1:0];
      target = entries[e].snp_victim ? entries[e].victim_addr : entries[e].addr;
      snp_entry[c] = e;
      snp_ok[c] = !srsp[c].tag[SNP_TAG_FWD_BIT] && entries[e].pending[c] &&
          !entries[e].unsent[c] && !(slot_valid[c] && slot_entry[c] == e) &&
          srsp[c].addr == target;

      gack_entry[c] = {core_t'(c), srsp[c].id};
      gack_ok[c] = (entries[gack_entry[c]].state == TRK_GRANTED) &&
          (entries[gack_entry[c]].addr == srsp[c].addr);

      // the RAC answers from its buffer while the fill pass is still in the bank, so a
      // GrantAck can arrive before the entry is granted: it is held until then
      gack_wait[c] = srsp_valid[c] && is_gack[c] && ((entries[gack_entry[c]].state == TRK_MISS) ||
          (entries[gack_entry[c]].state == TRK_MERGED)) &&
          (entries[gack_entry[c]].addr == srsp[c].addr);

      bad[c] = srsp_valid[c] && ((is_snp[c] && !snp_ok[c]) ||
          (is_gack[c] && !gack_ok[c] && !gack_wait[c]));
      wants_write[c] = srsp_valid[c] && is_data[c] && snp_ok[c];
    end
  end

  // one line of snoop data a cycle goes into the buffer
  bd_rr_arb #(
      .N(NUM_CORES)
  ) u_write_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(wants_write),
      .advance(write_valid),
      .gnt(write_gnt),
      .gnt_idx(write_idx),
      .gnt_valid(write_valid)
  );

  // a response waits only for the buffer write port or for its core's error slot
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      srsp_ready[c] = (!wants_write[c] || write_gnt[c]) && (!bad[c] || !err_pending_q[c]) &&
          !gack_wait[c];
      fire[c] = srsp_valid[c] && srsp_ready[c];
    end
  end

  assign ram_wen = write_valid;
  assign ram_waddr = snp_entry[write_idx];
  assign ram_wdata = srsp[write_idx].data;
  assign ram_poison = |srsp[write_idx].poison;

  // effects on the entries
  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      grant_ack[e] = 1'b0;
      for (int c = 0; c < NUM_CORES; c++) begin
        snp_count[e][c] = fire[c] && is_snp[c] && snp_ok[c] && snp_entry[c] == trk_idx_t'(e);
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
        if (fire[c] && bad[c]) begin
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
