module bd_wbb_formal
  import bd_pkg::*;
#(
    parameter  int ENTRIES = 4,
    parameter  int LINES_W = 2,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_BANKS-1:0] alloc_req,
    input logic [NUM_BANKS-1:0] alloc_wr,
    input logic [LINES_W-1:0] wr_line[NUM_BANKS],
    input logic [1:0] wr_bits[NUM_BANKS],
    input logic [NUM_BANKS-1:0] wr_poison,
    input logic rd_req,
    input wbb_idx_t rd_idx,
    input logic [LINES_W-1:0] rd_line,
    input logic putm_ready,
    input logic ack_valid,
    input fab_hdr_t ack_in,
    input logic [LINES_W-1:0] ack_line,
    input cluster_t cluster_id,
    input epoch_t epoch
);

  localparam int BITS = 3;

  // Lines are drawn from 2 ** LINES_W addresses and carry data only in their first and last
  // bit. The unit compares addresses only for equality and moves data without looking at it.
  line_addr_t wr_addr[NUM_BANKS];
  line_t wr_data[NUM_BANKS];
  line_addr_t rd_addr;
  fab_hdr_t ack_hdr;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      wr_addr[b] = LINE_ADDR_W'(wr_line[b]);
      wr_data[b] = '0;
      wr_data[b][0] = wr_bits[b][0];
      wr_data[b][LINE_W-1] = wr_bits[b][1];
    end
    rd_addr = LINE_ADDR_W'(rd_line);
    ack_hdr = ack_in;
    ack_hdr.addr = LINE_ADDR_W'(ack_line);
  end

  bd_cfg_if cfg ();
  bd_wbb_alloc_if alloc[NUM_BANKS] ();
  bd_lookup_if lookup[NUM_BANKS] ();
  bd_wbb_read_if rd ();
  bd_fab_tx_if dat_out ();
  bd_fab_rx_if rsp_in ();
  bd_wake_if wake ();
  bd_err_if err ();

  assign cfg.cluster_id = cluster_id;
  assign cfg.epoch = epoch;
  assign cfg.backoff_base = '0;
  assign cfg.esc_threshold = '0;
  assign cfg.ecc_inject_valid = 1'b0;
  assign cfg.ecc_inject_bits = '0;

  // banks: a write names the entry its bank was granted
  logic [NUM_BANKS-1:0] gnt;
  wbb_idx_t gnt_idx[NUM_BANKS];
  logic [NUM_BANKS-1:0] claim_q;
  logic [IDX_W-1:0] claim_idx_q[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign alloc[b].req = alloc_req[b];
    assign alloc[b].wr_valid = alloc_wr[b];
    assign alloc[b].wr_idx = WBB_W'(claim_idx_q[b]);
    assign alloc[b].wr_addr = wr_addr[b];
    assign alloc[b].wr_data = wr_data[b];
    assign alloc[b].wr_poison = wr_poison[b];
    assign gnt[b] = alloc[b].gnt;
    assign gnt_idx[b] = alloc[b].idx;
    assign lookup[b].valid = 1'b1;
    assign lookup[b].addr = wr_addr[b];
  end

  assign rd.req = rd_req;
  assign rd.idx = rd_idx;
  assign rd.addr = rd_addr;
  assign dat_out.ready = putm_ready;
  assign rsp_in.valid = ack_valid;
  assign rsp_in.hdr = ack_hdr;
  assign rsp_in.data = '0;
  assign rsp_in.poison = 1'b0;

  bd_wbb #(
      .ENTRIES(ENTRIES)
  ) u_wbb (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .alloc(alloc),
      .lookup(lookup),
      .rd(rd),
      .dat_out(dat_out),
      .rsp_in(rsp_in),
      .wake(wake),
      .err(err)
  );

  logic started_q = 1'b0;
  logic rst_q;
  logic reads_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    rst_q <= rst_n;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_q <= '0;
      reads_q <= 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) claim_idx_q[b] <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (gnt[b]) begin
          claim_q[b] <= 1'b1;
          claim_idx_q[b] <= gnt_idx[b][IDX_W-1:0];
        end
        if (alloc_wr[b]) claim_q[b] <= 1'b0;
      end
      if (rd.rsp_valid) reads_q <= 1'b0;
      if (rd_req) reads_q <= 1'b1;
    end
  end

  // the forward handler keeps one read out and names an entry that exists
  always_comb begin
    if (!started_q) assume (!rst_n);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (alloc_wr[b]) assume (claim_q[b]);
    end
    if (rd_req) assume (!reads_q && rd_idx < WBB_W'(ENTRIES));
  end

  // reference: each entry's generation, and the line it holds from its write to its own WbAck
  logic [GEN_W-1:0] ref_gen[ENTRIES];
  logic [ENTRIES-1:0] ref_held;
  logic [ENTRIES-1:0] ref_sent;
  line_addr_t ref_addr[ENTRIES];
  logic [BITS-1:0] ref_bits[ENTRIES];
  logic [ENTRIES-1:0] own_ack;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++)
    own_ack[e] = ack_valid && ack_hdr.msg_type == MSG_WBACK && ack_hdr.tag.entry == RAC_W'(e) &&
        ack_hdr.tag.gen == ref_gen[e] && ack_hdr.tag.attempt == '0 &&
        ack_hdr.addr == ref_addr[e] && ref_held[e] && ref_sent[e];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_held <= '0;
      ref_sent <= '0;
      for (int e = 0; e < ENTRIES; e++) begin
        ref_gen[e]  <= '0;
        ref_addr[e] <= '0;
        ref_bits[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (own_ack[e]) begin
          ref_held[e] <= 1'b0;
          ref_sent[e] <= 1'b0;
        end
        if (dat_out.valid && putm_ready && dat_out.hdr.tag.entry == RAC_W'(e)) ref_sent[e] <= 1'b1;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (gnt[b] && gnt_idx[b] == WBB_W'(e)) ref_gen[e] <= ref_gen[e] + 1'b1;
          if (alloc_wr[b] && claim_idx_q[b] == IDX_W'(e)) begin
            ref_held[e] <= 1'b1;
            ref_addr[e] <= wr_addr[b];
            ref_bits[e] <= {wr_poison[b], wr_data[b][LINE_W-1], wr_data[b][0]};
          end
        end
      end
    end
  end

  // history: the cycle before, which for a read answer is the cycle of the array read
  logic [ENTRIES-1:0] free_q;
  logic [ENTRIES-1:0] own_ack_q;
  logic [ENTRIES-1:0] held_q;
  line_addr_t addr_q[ENTRIES];
  logic [BITS-1:0] bits_q[ENTRIES];
  logic [IDX_W-1:0] read_idx_q;
  line_addr_t read_addr_q;

  always_ff @(posedge clk) begin
    free_q <= u_wbb.free_vec;
    own_ack_q <= own_ack;
    held_q <= ref_held;
    addr_q <= ref_addr;
    bits_q <= ref_bits;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_idx_q  <= '0;
      read_addr_q <= '0;
    end else if (rd_req) begin
      read_idx_q  <= rd_idx[IDX_W-1:0];
      read_addr_q <= rd_addr;
    end
  end

  // Invariants that tie the reference to the unit, so that k-induction closes. They hold in
  // every cycle after the first reset and are checked like the properties. The state numbers
  // are the encoding of wbb_state_e.
  localparam logic [2:0] ST_CLAIM = 3'd1;
  localparam logic [2:0] ST_STAGED = 3'd2;
  localparam logic [2:0] ST_SENDING = 3'd4;
  localparam logic [2:0] ST_WAIT = 3'd5;

  logic [2:0] state[ENTRIES];
  logic [BITS-1:0] ram_bits[ENTRIES];
  logic [BITS-1:0] stage_bits[NUM_BANKS];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      state[e] = 3'(u_wbb.st_q[e]);
      ram_bits[e] = {
        u_wbb.u_buf.g_flops.mem[e][LINE_W],
        u_wbb.u_buf.g_flops.mem[e][LINE_W-1],
        u_wbb.u_buf.g_flops.mem[e][0]
      };
    end
    for (int b = 0; b < NUM_BANKS; b++)
    stage_bits[b] = {
      u_wbb.stage_poison_q[b], u_wbb.stage_data_q[b][LINE_W-1], u_wbb.stage_data_q[b][0]
    };
  end

  always_ff @(posedge clk) begin
    if (started_q) begin
      for (int e = 0; e < ENTRIES; e++) begin
        assert (state[e] <= ST_WAIT);
        assert (ref_gen[e] == u_wbb.gen_q[e]);
        assert (ref_held[e] == (u_wbb.staged_vec[e] || u_wbb.live_vec[e]));
        assert (ref_sent[e] == (state[e] == ST_WAIT));
        if (ref_held[e]) assert (ref_addr[e] == u_wbb.addr_q[e]);
        if (u_wbb.live_vec[e]) assert (ram_bits[e] == ref_bits[e]);
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        assert (claim_q[b] == u_wbb.claim_q[b]);
        assert (!(u_wbb.claim_q[b] && u_wbb.stage_q[b]));
        if (claim_q[b]) assert (state[claim_idx_q[b]] == ST_CLAIM);
        if (u_wbb.stage_q[b]) begin
          assert (state[u_wbb.stage_idx_q[b]] == ST_STAGED);
          assert (stage_bits[b] == ref_bits[u_wbb.stage_idx_q[b]]);
        end
        for (int c = b + 1; c < NUM_BANKS; c++) begin
          if (claim_q[b] && claim_q[c]) assert (claim_idx_q[b] != claim_idx_q[c]);
          if (u_wbb.stage_q[b] && u_wbb.stage_q[c])
            assert (u_wbb.stage_idx_q[b] != u_wbb.stage_idx_q[c]);
        end
      end
      if (u_wbb.out_load_q || u_wbb.out_valid_q) assert (state[u_wbb.out_idx_q] == ST_SENDING);
      assert (read_idx_q == u_wbb.fwd_idx_q && read_addr_q == u_wbb.fwd_addr_q);
      if (u_wbb.fwd_rsp_q) assert (u_wbb.fwd_sel_q == ENTRIES'(1) << u_wbb.fwd_idx_q);
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n && rst_q) begin
      // an entry is freed only by its own WbAck
      for (int e = 0; e < ENTRIES; e++) begin
        if (!free_q[e] && u_wbb.free_vec[e]) assert (own_ack_q[e]);
      end

      // a hit returns the line the forward asked for, from an entry that held it at the read
      if (rd.hit) begin
        assert (held_q[read_idx_q] && addr_q[read_idx_q] == read_addr_q);
        assert ({rd.poison, rd.data[LINE_W-1], rd.data[0]} == bits_q[read_idx_q]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n && rst_q) begin
      cover (!free_q[0] && u_wbb.free_vec[0] && ref_gen[0] == GEN_W'(2));
      cover (rd.hit && ref_gen[read_idx_q] == GEN_W'(2));
      cover (rd.rsp_valid && !rd.hit && held_q[read_idx_q] && ref_gen[read_idx_q] == GEN_W'(2));
      cover (ack_valid && ack_hdr.msg_type == MSG_WBACK && ack_hdr.tag.entry == '0 &&
             ack_hdr.tag.gen != ref_gen[0] && ref_held[0] && ref_sent[0] && !u_wbb.free_vec[0]);
    end
  end

endmodule
