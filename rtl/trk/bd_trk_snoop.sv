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

  logic [NUM_CORES-1:0] slot_open;
  logic [NUM_TRK-1:0] want;
  logic [NUM_TRK-1:0] gnt;
  trk_idx_t gnt_idx;
  logic gnt_valid;
  core_vec_t send;
  core_snp_op_e pick_op;
  line_addr_t pick_addr;
  logic [NUM_CORES-1:0] valid_q;
  snoop_t snp_q[NUM_CORES];
  trk_idx_t entry_q[NUM_CORES];

  // One entry a cycle loads the snoop slots of all its cores that are free.
  // A single pick keeps the entries to one wide read instead of one per core.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) slot_open[c] = !valid_q[c] || snp_ready[c];
    for (int e = 0; e < NUM_TRK; e++) want[e] = (entries[e].unsent & slot_open) != '0;
  end

  bd_rr_arb #(
      .N(NUM_TRK)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(want),
      .advance(gnt_valid),
      .gnt(gnt),
      .gnt_idx(gnt_idx),
      .gnt_valid(gnt_valid)
  );

  always_comb begin
    send = '0;
    pick_op = core_snp_op_e'('0);
    pick_addr = '0;
    for (int e = 0; e < NUM_TRK; e++) begin
      snp_load[e] = gnt[e] ? (entries[e].unsent & slot_open) : '0;
      send = send | snp_load[e];
      if (gnt[e]) begin
        pick_op = core_snp_op_e'(pick_op | entries[e].snp_op);
        pick_addr = pick_addr |
            snoop_addr(entries[e].snp_victim, entries[e].victim_addr, entries[e].addr);
      end
    end
  end

  // slots, one per core
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[c] <= 1'b0;
        snp_q[c]   <= '0;
        entry_q[c] <= '0;
      end else if (send[c]) begin
        valid_q[c] <= 1'b1;
        entry_q[c] <= gnt_idx;
        snp_q[c].core <= core_t'(c);
        snp_q[c].op <= pick_op;
        snp_q[c].addr <= pick_addr;
        snp_q[c].tag <= {1'b0, gnt_idx};
      end else if (snp_ready[c]) begin
        valid_q[c] <= 1'b0;
      end
    end

    assign snp_valid[c] = valid_q[c];
    assign snp[c] = snp_q[c];
    assign slot_valid[c] = valid_q[c];
    assign slot_entry[c] = entry_q[c];
  end

endmodule
