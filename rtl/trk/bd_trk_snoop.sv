module bd_trk_snoop
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // each entry is passed whole and only its snoop fields are read here
    input trk_entry_t entries[NUM_TRK],
    // verilator lint_on UNUSEDSIGNAL
    output logic [NUM_CORES-1:0] snp_valid,
    output snoop_t snp[NUM_CORES],
    input logic [NUM_CORES-1:0] snp_ready,
    output core_vec_t snp_load[NUM_TRK],
    output logic [NUM_CORES-1:0] slot_valid,
    output trk_idx_t slot_entry[NUM_CORES]
);

  logic [NUM_TRK-1:0] load_gnt[NUM_CORES];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic [NUM_TRK-1:0] want;
    logic [NUM_TRK-1:0] gnt;
    trk_idx_t gnt_idx;
    logic gnt_valid;
    logic load;
    logic valid_q;
    snoop_t snp_q;
    trk_idx_t entry_q;

    always_comb begin
      for (int e = 0; e < NUM_TRK; e++) want[e] = entries[e].unsent[c];
    end

    bd_rr_arb #(
        .N(NUM_TRK)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(want),
        .advance(load),
        .gnt(gnt),
        .gnt_idx(gnt_idx),
        .gnt_valid(gnt_valid)
    );

    assign load = gnt_valid && (!valid_q || snp_ready[c]);
    assign load_gnt[c] = load ? gnt : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
        snp_q   <= '0;
        entry_q <= '0;
      end else if (load) begin
        valid_q <= 1'b1;
        entry_q <= gnt_idx;
        snp_q.core <= core_t'(c);
        snp_q.op <= entries[gnt_idx].snp_op;
        snp_q.addr <= entries[gnt_idx].snp_victim ? entries[gnt_idx].victim_addr :
            entries[gnt_idx].addr;
        snp_q.tag <= {1'b0, gnt_idx};
      end else if (snp_ready[c]) begin
        valid_q <= 1'b0;
      end
    end

    assign snp_valid[c] = valid_q;
    assign snp[c] = snp_q;
    assign slot_valid[c] = valid_q;
    assign slot_entry[c] = entry_q;
  end

  // per entry, the cores whose snoop left the queue this cycle
  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      for (int c = 0; c < NUM_CORES; c++) snp_load[e][c] = load_gnt[c][e];
    end
  end

endmodule
