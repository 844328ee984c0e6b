module bd_core_ingress
  import bd_pkg::*;
#(
    parameter int SRSP_QUEUE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    bd_init_if.user init,

    input logic [NUM_CORES-1:0] core_req_valid,
    output logic [NUM_CORES-1:0] core_req_ready,
    input logic [NUM_CORES-1:0][1:0] core_req_op,
    input logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_req_id,
    // the byte offset of a request address is ignored
    // verilator lint_off UNUSEDSIGNAL
    input logic [NUM_CORES-1:0][PA_W-1:0] core_req_addr,
    // verilator lint_on UNUSEDSIGNAL

    input logic [NUM_CORES-1:0] core_srsp_valid,
    output logic [NUM_CORES-1:0] core_srsp_ready,
    input logic [NUM_CORES-1:0][1:0] core_srsp_op,
    input logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_srsp_id,
    input logic [NUM_CORES-1:0][SNP_TAG_W-1:0] core_srsp_tag,
    // verilator lint_off UNUSEDSIGNAL
    input logic [NUM_CORES-1:0][PA_W-1:0] core_srsp_addr,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_CORES-1:0] core_srsp_beat,
    input logic [NUM_CORES-1:0][BEAT_W-1:0] core_srsp_data,
    input logic [NUM_CORES-1:0] core_srsp_poison,

    input core_vec_t rsp_full,
    bd_req_if.src req_out[NUM_BANKS],
    bd_pass_if.src wb_out[NUM_BANKS],
    bd_trk_alloc_if.ingress trk_alloc,
    bd_srsp_if.src srsp_trk[NUM_CORES],
    bd_srsp_if.src srsp_fwd[NUM_CORES],
    bd_evt_if.listen evt[NUM_BANKS],
    bd_err_if.src err
);

  localparam int NUM_IDS = 1 << TXN_ID_W;
  localparam int NUM_ERR_SRC = 2 * NUM_CORES;
  localparam int ERR_SRC_W = $clog2(NUM_ERR_SRC);

  // flat views of the interface arrays
  logic [NUM_BANKS-1:0] bank_req_valid;
  logic [NUM_BANKS-1:0] bank_req_ready;
  core_req_t [NUM_BANKS-1:0] bank_req;
  logic [NUM_BANKS-1:0] bank_from_port;
  logic [NUM_BANKS-1:0] bank_cancel;
  logic [NUM_BANKS-1:0] bank_cancel_q;
  logic [NUM_BANKS-1:0] bank_wb_valid;
  logic [NUM_BANKS-1:0] bank_wb_ready;
  logic [NUM_BANKS-1:0] bank_wb_held;
  logic [NUM_BANKS-1:0] bank_wb_held_q;
  pass_t [NUM_BANKS-1:0] bank_wb_pass;
  logic [NUM_BANKS-1:0] evt_valid;
  bank_evt_t [NUM_BANKS-1:0] evt_data;
  logic [NUM_CORES-1:0] trk_valid;
  logic [NUM_CORES-1:0] trk_ready;
  logic [NUM_CORES-1:0] fwd_valid;
  logic [NUM_CORES-1:0] fwd_ready;
  srsp_line_t [NUM_CORES-1:0] srsp_head;
  srsp_line_t [NUM_CORES-1:0] wb_head;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_if
    assign req_out[b].valid = bank_req_valid[b];
    assign req_out[b].req = bank_req[b];
    assign req_out[b].cancel = bank_cancel_q[b];
    assign bank_req_ready[b] = req_out[b].ready;
    assign wb_out[b].valid = bank_wb_valid[b];
    assign wb_out[b].pass = bank_wb_pass[b];
    assign bank_wb_ready[b] = wb_out[b].ready;
    assign bank_wb_held[b] = wb_out[b].slot_held;
    assign evt_valid[b] = evt[b].valid;
    assign evt_data[b] = evt[b].evt;
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_if
    assign srsp_trk[c].valid = trk_valid[c];
    assign srsp_trk[c].srsp = srsp_head[c];
    assign trk_ready[c] = srsp_trk[c].ready;
    assign srsp_fwd[c].valid = fwd_valid[c];
    assign srsp_fwd[c].srsp = srsp_head[c];
    assign fwd_ready[c] = srsp_fwd[c].ready;
  end

  // port registers
  logic [NUM_CORES-1:0] port_valid_q;
  core_req_t [NUM_CORES-1:0] port_req_q;
  logic [NUM_CORES-1:0] last_valid_q;
  txn_id_t [NUM_CORES-1:0] last_id_q;
  logic [NUM_CORES-1:0] verdict_q;
  logic [NUM_CORES-1:0] ack_given;

  logic [NUM_CORES-1:0] port_take;
  logic [NUM_CORES-1:0] port_bad_op;
  logic [NUM_CORES-1:0] port_id_busy;
  logic [NUM_CORES-1:0] port_good;
  logic [NUM_CORES-1:0] port_leave;
  logic [NUM_CORES-1:0] port_drop;
  bank_t [NUM_CORES-1:0] port_bank;

  // copies for the bank picks, a cycle old
  core_vec_t rsp_full_q;
  core_vec_t given_back_q;

  // request slots, one per core and transaction ID
  logic [NUM_CORES-1:0][NUM_IDS-1:0] slot_valid_q;
  core_req_op_e [NUM_CORES-1:0][NUM_IDS-1:0] slot_op_q;
  line_addr_t [NUM_CORES-1:0][NUM_IDS-1:0] slot_addr_q;
  logic [NUM_CORES-1:0][NUM_BANKS-1:0] slot_any;
  txn_id_t [NUM_CORES-1:0][NUM_BANKS-1:0] slot_pick;
  logic [NUM_CORES-1:0][NUM_BANKS-1:0] slot_taken;
  core_req_t [NUM_CORES-1:0][NUM_BANKS-1:0] slot_req;
  logic [NUM_CORES-1:0][NUM_BANKS-1:0] bypass_offer;
  logic [NUM_CORES-1:0][NUM_BANKS-1:0] bypass_taken;

  // error records waiting for the log
  logic [NUM_CORES-1:0] req_err_valid_q;
  err_rec_t [NUM_CORES-1:0] req_err_rec_q;
  logic [NUM_CORES-1:0] srsp_err_valid_q;
  err_rec_t [NUM_CORES-1:0] srsp_err_rec_q;
  logic [NUM_ERR_SRC-1:0] err_gnt;
  logic [ERR_SRC_W-1:0] err_gnt_idx;
  logic err_gnt_valid;
  err_rec_t [NUM_ERR_SRC-1:0] err_recs;

  // request checks
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_req_port
    trk_idx_t trk;
    logic busy;
    logic await_ack;
    logic [NUM_IDS-1:0] rel_hit;
    logic same_id;
    trk_idx_t new_trk;
    line_addr_t new_addr;
    logic new_rel_hit;
    logic new_acked;
    logic new_free;
    logic new_pass;
    logic stay_acked;
    logic stay_free;
    logic stay_pass;

    assign trk  = {core_t'(c), port_req_q[c].id};
    assign busy = trk_alloc.busy[trk];

    // Each entry of the core is compared and the hit is picked by ID after, so
    // that the ID mux is not ahead of the compare on the path to the tracker claim.
    for (genvar i = 0; i < NUM_IDS; i++) begin : g_rel
      assign rel_hit[i] = trk_alloc.rel_main[{core_t'(c), txn_id_t'(i)}] &&
          (trk_alloc.rel_addr[{core_t'(c), txn_id_t'(i)}] == port_req_q[c].addr);
    end

    // A request for the line that its own entry's release record still holds is
    // held like one that awaits a GrantAck. The bank would take the record for the
    // request's own lock and read it as a wait for a write-back buffer entry.
    assign await_ack = trk_alloc.await_ack[trk] || (!busy && rel_hit[port_req_q[c].id]);
    assign port_bank[c] = addr_bank(port_req_q[c].addr);

    // the tracker shows an entry busy only from the cycle after its request was taken
    assign same_id = last_valid_q[c] && (last_id_q[c] == port_req_q[c].id);

    assign port_bad_op[c] = port_valid_q[c] && !same_id && (port_req_q[c].op == REQ_RSVD);
    assign port_id_busy[c] = port_valid_q[c] && !same_id && !port_bad_op[c] && busy && !await_ack;
    assign port_good[c] = port_valid_q[c] && !same_id && !port_bad_op[c] && !busy && !await_ack;
    assign port_leave[c] = port_good[c];
    assign port_drop[c] = (port_bad_op[c] || port_id_busy[c]) && !req_err_valid_q[c];

    assign core_req_ready[c] = init.ports_open && (!port_valid_q[c] || port_leave[c] || port_drop[c]);
    assign port_take[c] = core_req_valid[c] && core_req_ready[c];

    assign trk_alloc.valid[c] = port_leave[c];
    assign trk_alloc.req[c] = port_req_q[c];

    // predicted check of the next cycle's port request
    assign new_trk = {core_t'(c), txn_id_t'(core_req_id[c])};
    assign new_addr = core_req_addr[c][PA_W-1:LINE_OFFSET_W];
    assign new_rel_hit = trk_alloc.rel_main[new_trk] && (trk_alloc.rel_addr[new_trk] == new_addr);

    // A GrantAck handed to the tracker now leaves its entry idle in the next cycle,
    // with the release record on the GrantAck's line.
    assign new_acked = ack_given[c] && (srsp_head[c].id == core_req_id[c]);
    assign new_free = new_acked ? (srsp_head[c].addr != new_addr) :
        !trk_alloc.busy[new_trk] && !trk_alloc.await_ack[new_trk] && !new_rel_hit;
    assign stay_acked = ack_given[c] && (srsp_head[c].id == port_req_q[c].id);
    assign stay_free = stay_acked ? (srsp_head[c].addr != port_req_q[c].addr) :
        !busy && !trk_alloc.await_ack[trk] && !rel_hit[port_req_q[c].id];

    // The port's request of this cycle may claim the same entry, which the tracker
    // shows busy a cycle late, so a new request on the port's ID is not predicted to pass.
    assign new_pass = (core_req_op_e'(core_req_op[c]) != REQ_RSVD) &&
        !(port_valid_q[c] && (port_req_q[c].id == core_req_id[c])) && new_free;
    assign stay_pass = (port_req_q[c].op != REQ_RSVD) && stay_free;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        port_valid_q[c] <= 1'b0;
        last_valid_q[c] <= 1'b0;
        last_id_q[c] <= '0;
        verdict_q[c] <= 1'b0;
      end else begin
        if (port_take[c]) port_valid_q[c] <= 1'b1;
        else if (port_leave[c] || port_drop[c]) port_valid_q[c] <= 1'b0;
        last_valid_q[c] <= port_leave[c];
        last_id_q[c] <= port_req_q[c].id;
        verdict_q[c] <= port_take[c] ? new_pass : stay_pass;
      end
    end

    always_ff @(posedge clk) begin
      if (port_take[c]) begin
        port_req_q[c].core <= core_t'(c);
        port_req_q[c].id   <= core_req_id[c];
        port_req_q[c].op   <= core_req_op_e'(core_req_op[c]);
        port_req_q[c].addr <= core_req_addr[c][PA_W-1:LINE_OFFSET_W];
      end
    end

    // one pending report per core; a bad request waits in the port while it is taken
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        req_err_valid_q[c] <= 1'b0;
      end else if (port_drop[c]) begin
        req_err_valid_q[c] <= 1'b1;
      end else if (err_gnt[c]) begin
        req_err_valid_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (port_drop[c]) begin
        req_err_rec_q[c].syndrome <= port_bad_op[c] ? SYN_REQ_OPCODE : SYN_REQ_ID_BUSY;
        req_err_rec_q[c].source <= ERR_SRC_CORE;
        req_err_rec_q[c].msg_type <= 5'(port_req_q[c].op);
        req_err_rec_q[c].src_node <= '0;
        req_err_rec_q[c].core <= core_t'(c);
        req_err_rec_q[c].addr <= port_req_q[c].addr;
      end
    end

    // slots, filled from the port unless a bank takes the request at once
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_valid_q[c] <= '0;
      end else begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (slot_taken[c][b]) slot_valid_q[c][slot_pick[c][b]] <= 1'b0;
        end
        if (port_leave[c] && bypass_taken[c] == '0) slot_valid_q[c][port_req_q[c].id] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (port_leave[c]) begin
        slot_op_q[c][port_req_q[c].id]   <= port_req_q[c].op;
        slot_addr_q[c][port_req_q[c].id] <= port_req_q[c].addr;
      end
    end

    // per bank, the next slot by ID
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_slot_pick
      logic [NUM_IDS-1:0] here;

      for (genvar i = 0; i < NUM_IDS; i++) begin : g_here
        assign here[i] = slot_valid_q[c][i] && (addr_bank(slot_addr_q[c][i]) == bank_t'(b));
      end

      bd_rr_arb #(
          .N(NUM_IDS)
      ) u_id_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(here),
          .advance(slot_taken[c][b]),
          // verilator lint_off PINCONNECTEMPTY
          // the index drives the mux
          .gnt(),
          // verilator lint_on PINCONNECTEMPTY
          .gnt_idx(slot_pick[c][b]),
          .gnt_valid(slot_any[c][b])
      );

      assign slot_req[c][b].core = core_t'(c);
      assign slot_req[c][b].id = slot_pick[c][b];
      assign slot_req[c][b].op = slot_op_q[c][slot_pick[c][b]];
      assign slot_req[c][b].addr = slot_addr_q[c][slot_pick[c][b]];
      assign bypass_offer[c][b] = port_valid_q[c] && verdict_q[c] && (port_bank[c] == bank_t'(b)) &&
          !slot_any[c][b];
    end
  end

  // bank request arbitration over the cores, a slot or else the port register
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_req_bank
    logic [NUM_CORES-1:0] cand;
    logic [NUM_CORES-1:0] gnt;
    core_t gnt_idx;
    logic gnt_valid;
    logic taken;

    // A core with no free response line is left out, so it never holds the bank,
    // and so is a core whose replay or completion the tracker gave back, so that
    // its own new requests cannot take every slot the pass waits for. Both come
    // from the copies of the cycle before, and the bank's own rsp_full check
    // refuses a request offered in the cycle the core filled.
    for (genvar c = 0; c < NUM_CORES; c++) begin : g_cand
      assign cand[c] = (slot_any[c][b] || bypass_offer[c][b]) && !rsp_full_q[c] && !given_back_q[c];
      assign slot_taken[c][b] = gnt[c] && slot_any[c][b] && bank_req_ready[b];
      assign bypass_taken[c][b] = gnt[c] && !slot_any[c][b] && bank_req_ready[b];
    end

    assign taken = gnt_valid && bank_req_ready[b];
    assign bank_req_valid[b] = gnt_valid;
    assign bank_from_port[b] = gnt_valid && !slot_any[gnt_idx][b];
    assign bank_req[b] = slot_any[gnt_idx][b] ? slot_req[gnt_idx][b] : port_req_q[gnt_idx];

    // a request the bank took from a port register that fails its check is cancelled
    assign bank_cancel[b] = taken && bank_from_port[b] && !port_good[gnt_idx];

    bd_rr_arb #(
        .N(NUM_CORES),
        .HOLD(1'b1)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(cand),
        .advance(taken),
        .gnt(gnt),
        .gnt_idx(gnt_idx),
        .gnt_valid(gnt_valid)
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_cancel_q <= '0;
      bank_wb_held_q <= '0;
      rsp_full_q <= '0;
      given_back_q <= '0;
    end else begin
      bank_cancel_q <= bank_cancel;
      bank_wb_held_q <= bank_wb_held;
      rsp_full_q <= rsp_full;
      given_back_q <= trk_alloc.given_back;
    end
  end

  // GrantAcks handed to the tracker
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_ack
    assign ack_given[c] = trk_valid[c] && trk_ready[c] && (srsp_head[c].op == SRSP_GRANTACK);
  end

  // snoop responses and write-backs, in arrival order per core
  logic [NUM_CORES-1:0] wb_valid;
  // verilator lint_off UNUSEDSIGNAL
  // read only by the bound checker
  logic [NUM_CORES-1:0] wb_wait_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_CORES-1:0][NUM_BANKS-1:0] wb_offer;
  logic [NUM_CORES-1:0][NUM_BANKS-1:0] wb_taken;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_srsp
    bd_core_srsp #(
        .CORE (c),
        .DEPTH(SRSP_QUEUE_DEPTH)
    ) u_srsp (
        .clk(clk),
        .rst_n(rst_n),
        .open(init.fabric_open),
        .in_valid(core_srsp_valid[c]),
        .in_ready(core_srsp_ready[c]),
        .in_op(core_srsp_op_e'(core_srsp_op[c])),
        .in_id(core_srsp_id[c]),
        .in_tag(core_srsp_tag[c]),
        .in_addr(core_srsp_addr[c][PA_W-1:LINE_OFFSET_W]),
        .in_beat(core_srsp_beat[c]),
        .in_data(core_srsp_data[c]),
        .in_poison(core_srsp_poison[c]),
        .head(srsp_head[c]),
        .wb_head(wb_head[c]),
        .trk_valid(trk_valid[c]),
        .trk_ready(trk_ready[c]),
        .fwd_valid(fwd_valid[c]),
        .fwd_ready(fwd_ready[c]),
        .wb_valid(wb_valid[c]),
        .wb_taken(|wb_taken[c]),
        .wb_wait(wb_wait_q[c]),
        .evt_valid(evt_valid),
        .evt_data(evt_data),
        .err_valid(srsp_err_valid_q[c]),
        .err_rec(srsp_err_rec_q[c]),
        .err_taken(err_gnt[NUM_CORES+c])
    );

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_offer
      assign wb_offer[c][b] = wb_valid[c] && (addr_bank(wb_head[c].addr) == bank_t'(b));
    end
  end

  // write-back passes, round-robin per bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_wb_bank
    logic [NUM_CORES-1:0] cand;
    logic [NUM_CORES-1:0] gnt;
    core_t gnt_idx;
    logic gnt_valid;

    // A full core is passed over unless the bank may hold the slot it asked for
    // the write-back on offer. That write-back stays on offer by the hold of the
    // pick, since a bank asks only for a core that is not full. Both conditions
    // are taken a cycle old, which keeps the inputs off the pass to the bank: the
    // cycle after the ask is covered by the core not being full when it was asked
    // for, and every later cycle by the bank's hold of the cycle before.
    for (genvar c = 0; c < NUM_CORES; c++) begin : g_cand
      assign cand[c] = wb_offer[c][b] && (!rsp_full_q[c] || bank_wb_held_q[b]);
      assign wb_taken[c][b] = gnt[c] && bank_wb_ready[b];
    end

    always_comb begin
      bank_wb_pass[b] = '0;
      bank_wb_pass[b].kind = PASS_WB;
      bank_wb_pass[b].addr = wb_head[gnt_idx].addr;
      bank_wb_pass[b].trk = {gnt_idx, TXN_ID_W'(0)};
      bank_wb_pass[b].cores = core_vec_t'(1) << gnt_idx;
      bank_wb_pass[b].has_data = 1'b1;
      bank_wb_pass[b].dirty = 1'b1;
      bank_wb_pass[b].poison = |wb_head[gnt_idx].poison;
      bank_wb_pass[b].data = wb_head[gnt_idx].data;
    end

    assign bank_wb_valid[b] = gnt_valid;

    bd_rr_arb #(
        .N(NUM_CORES),
        .HOLD(1'b1)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(cand),
        .advance(gnt_valid && bank_wb_ready[b]),
        .gnt(gnt),
        .gnt_idx(gnt_idx),
        .gnt_valid(gnt_valid)
    );
  end

  // error reports, one a cycle
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_err_rec
    assign err_recs[c] = req_err_rec_q[c];
    assign err_recs[NUM_CORES+c] = srsp_err_rec_q[c];
  end

  assign err.valid = err_gnt_valid;
  assign err.rec   = err_recs[err_gnt_idx];

  bd_rr_arb #(
      .N(NUM_ERR_SRC)
  ) u_err_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req({srsp_err_valid_q, req_err_valid_q}),
      .advance(1'b1),
      .gnt(err_gnt),
      .gnt_idx(err_gnt_idx),
      .gnt_valid(err_gnt_valid)
  );

endmodule
