module bd_fwd_recall
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bd_fwd_recall_if.recall ent,
    output logic [NUM_CORES-1:0] snp_valid,
    input logic snp_ready[NUM_CORES],
    output snoop_t [NUM_CORES-1:0] snp_msg,
    input logic [NUM_CORES-1:0] srsp_valid,
    input srsp_line_t srsp_msg[NUM_CORES],
    output logic [NUM_CORES-1:0] srsp_ready,
    input line_addr_t lk_addr[NUM_BANKS],
    output logic [NUM_BANKS-1:0] lk_hit,
    output fwd_idx_t lk_owner[NUM_BANKS],
    output logic [NUM_BANKS-1:0][NUM_WAYS-1:0] lk_ways
);

  core_snp_op_e snp_op_q[NUM_FWD];
  core_vec_t snp_todo_q[NUM_FWD];
  core_vec_t snp_pend_q[NUM_FWD];
  core_vec_t recall_cores_q[NUM_FWD];
  way_t recall_way_q[NUM_FWD];
  logic [NUM_FWD-1:0] recalling_q;
  logic [NUM_FWD-1:0] rc_data_q;
  fwd_idx_t free_idx;

  assign free_idx = ent.take_idx;

  // recall lock seen by the banks' P1 lookups
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      lk_hit[b]   = 1'b0;
      lk_owner[b] = '0;
      lk_ways[b]  = '0;
      for (int f = NUM_FWD - 1; f >= 0; f--) begin
        if (recalling_q[f] && ent.addr[f] == lk_addr[b]) begin
          lk_hit[b]   = 1'b1;
          lk_owner[b] = FWD_W'(f);
        end
        if (recalling_q[f] && same_set(ent.addr[f], lk_addr[b])) lk_ways[b][recall_way_q[f]] = 1'b1;
      end
    end
  end

  // the lock is held from the recall result to the entry's next result
  always_ff @(posedge clk) begin
    if (!rst_n) recalling_q <= '0;
    else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ent.res_valid[b]) recalling_q[ent.res[b].fwd] <= (ent.res[b].fwd_result == FWDR_RECALL);
      end
      if (ent.take) recalling_q[free_idx] <= 1'b0;
    end
  end

  // snoop responses, one core a cycle, only while the store's write port is free
  logic [CORE_W-1:0] srsp_pick;
  logic srsp_any;
  logic srsp_open;
  logic srsp_take;
  // verilator lint_off UNUSEDSIGNAL
  // the port names the core, and the transaction id belongs to GrantAck only
  srsp_line_t srsp_cur;
  // verilator lint_on UNUSEDSIGNAL
  fwd_idx_t srsp_f;
  logic [NUM_FWD-1:0] srsp_match;
  logic srsp_ok;
  logic srsp_data;
  logic err_srsp_q;
  err_rec_t err_srsp_rec_q;

  assign srsp_open = ent.port_free && !err_srsp_q;

  bd_rr_arb #(
      .N(NUM_CORES)
  ) u_srsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(srsp_valid),
      .advance(srsp_take),
      // verilator lint_off PINCONNECTEMPTY
      // the index is enough, the one-hot grant is not used
      .gnt(),
      // verilator lint_on PINCONNECTEMPTY
      .gnt_idx(srsp_pick),
      .gnt_valid(srsp_any)
  );

  always_comb begin
    srsp_ready = '0;
    if (srsp_any && srsp_open) srsp_ready[srsp_pick] = 1'b1;
  end

  assign srsp_take = srsp_any && srsp_open;
  assign srsp_cur = srsp_msg[srsp_pick];
  assign srsp_f = srsp_cur.tag[FWD_W-1:0];
  // each entry checks the response against its own snoop, the tag picks one
  always_comb begin
    for (int f = 0; f < NUM_FWD; f++)
    srsp_match[f] = (srsp_f == FWD_W'(f)) && ent.snooping[f] && snp_pend_q[f][srsp_pick] &&
        (srsp_cur.addr == ent.addr[f]);
  end

  assign srsp_ok = srsp_cur.tag[SNP_TAG_FWD_BIT] && (srsp_cur.tag[SNP_TAG_FWD_BIT-1:FWD_W] == '0) &&
      (srsp_match != '0) && (srsp_cur.op == SRSP_SNPACK || srsp_cur.op == SRSP_SNPACKDATA);
  assign srsp_data = srsp_take && srsp_ok && (srsp_cur.op == SRSP_SNPACKDATA);

  assign ent.write = srsp_data;
  assign ent.write_idx = srsp_f;
  assign ent.write_data = srsp_cur.data;
  assign ent.write_poison = |srsp_cur.poison;

  // snoop ports, each holding its offer until taken
  logic [NUM_CORES-1:0] snp_fire;
  fwd_idx_t snp_f[NUM_CORES];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_snp
    logic [NUM_FWD-1:0] want;
    logic [NUM_FWD-1:0] gnt;
    logic [FWD_W-1:0] pick;
    logic any;
    logic op;
    line_addr_t addr;

    always_comb begin
      for (int f = 0; f < NUM_FWD; f++) want[f] = ent.snooping[f] && snp_todo_q[f][c];
    end

    bd_rr_arb #(
        .N(NUM_FWD),
        .HOLD(1'b1)
    ) u_snp_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(want),
        .advance(snp_fire[c]),
        .gnt(gnt),
        .gnt_idx(pick),
        .gnt_valid(any)
    );

    assign snp_f[c] = FWD_W'(pick);
    assign snp_valid[c] = any;
    assign snp_fire[c] = any && snp_ready[c];

    always_comb begin
      op   = '0;
      addr = '0;
      for (int f = 0; f < NUM_FWD; f++) begin
        op   = op | (snp_op_q[f] & gnt[f]);
        addr = addr | (ent.addr[f] & {LINE_ADDR_W{gnt[f]}});
      end
    end

    always_comb begin
      snp_msg[c].core = CORE_W'(c);
      snp_msg[c].op   = core_snp_op_e'(op);
      snp_msg[c].addr = addr;
      snp_msg[c].tag  = {1'b1, (SNP_TAG_W - 1 - FWD_W)'(0), FWD_W'(pick)};
    end
  end

  // a response nobody waits for is reported once the intake's report is out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_srsp_q <= 1'b0;
      err_srsp_rec_q <= '0;
    end else begin
      if (ent.err_taken) err_srsp_q <= 1'b0;
      if (srsp_take && !srsp_ok) begin
        err_srsp_q <= 1'b1;
        err_srsp_rec_q.syndrome <= SYN_SNP_NOT_PENDING;
        err_srsp_rec_q.source <= ERR_SRC_FWD;
        err_srsp_rec_q.msg_type <= 5'(srsp_cur.op);
        err_srsp_rec_q.src_node <= '0;
        err_srsp_rec_q.core <= srsp_pick;
        err_srsp_rec_q.addr <= srsp_cur.addr;
      end
    end
  end

  assign ent.err_valid = err_srsp_q;
  assign ent.err_rec   = err_srsp_rec_q;

  // recall state of each entry
  always_comb begin
    for (int f = 0; f < NUM_FWD; f++) begin
      ent.done[f]  = (snp_todo_q[f] == '0) && (snp_pend_q[f] == '0);
      ent.cores[f] = recall_cores_q[f];
    end
  end

  assign ent.has_data = rc_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FWD; f++) begin
        snp_op_q[f] <= SNP_SHARED;
        snp_todo_q[f] <= '0;
        snp_pend_q[f] <= '0;
        recall_cores_q[f] <= '0;
        recall_way_q[f] <= '0;
      end
      rc_data_q <= '0;
    end else begin
      // snoops out, responses in
      for (int c = 0; c < NUM_CORES; c++) begin
        if (snp_fire[c]) begin
          snp_todo_q[snp_f[c]][c] <= 1'b0;
          snp_pend_q[snp_f[c]][c] <= 1'b1;
        end
      end
      if (srsp_take && srsp_ok) begin
        snp_pend_q[srsp_f][srsp_pick] <= 1'b0;
        if (srsp_cur.op == SRSP_SNPACKDATA) rc_data_q[srsp_f] <= 1'b1;
      end

      // a recall starts
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ent.res_valid[b] && ent.res[b].fwd_result == FWDR_RECALL) begin
          snp_op_q[ent.res[b].fwd] <= ent.res[b].snp_op;
          snp_todo_q[ent.res[b].fwd] <= ent.res[b].cores;
          snp_pend_q[ent.res[b].fwd] <= '0;
          recall_cores_q[ent.res[b].fwd] <= ent.res[b].cores;
          recall_way_q[ent.res[b].fwd] <= ent.res[b].way;
          rc_data_q[ent.res[b].fwd] <= 1'b0;
        end
      end

      for (int f = 0; f < NUM_FWD; f++) begin
        if (ent.answered[f]) rc_data_q[f] <= 1'b0;
      end

      if (ent.take) begin
        rc_data_q[free_idx] <= 1'b0;
      end
    end
  end

endmodule
