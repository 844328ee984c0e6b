module bd_wbb
  import bd_pkg::*;
#(
    parameter  int ENTRIES = NUM_WBB,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    bd_cfg_if.user cfg,
    bd_wbb_alloc_if.wbb alloc[NUM_BANKS],
    bd_lookup_if.wbb lookup[NUM_BANKS],
    bd_wbb_read_if.wbb rd,
    bd_fab_tx_if.src dat_out,
    bd_fab_rx_if.dst rsp_in,
    bd_wake_if.wbb wake,
    bd_err_if.src err
);

  localparam int BUF_W = LINE_W + 1;

  typedef enum logic [2:0] {
    W_FREE,
    W_CLAIM,
    W_STAGED,
    W_PUTM,
    W_SENDING,
    W_WAIT
  } wbb_state_e;

  wbb_state_e st_q[ENTRIES];
  logic [GEN_W-1:0] gen_q[ENTRIES];
  line_addr_t addr_q[ENTRIES];

  // bank side, flattened
  logic alloc_req[NUM_BANKS];
  logic alloc_wr[NUM_BANKS];
  logic [IDX_W-1:0] alloc_wr_idx[NUM_BANKS];
  line_addr_t alloc_wr_addr[NUM_BANKS];
  line_t alloc_wr_data[NUM_BANKS];
  logic alloc_wr_poison[NUM_BANKS];
  logic [NUM_BANKS-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx[NUM_BANKS];
  line_addr_t lookup_addr[NUM_BANKS];
  logic [NUM_BANKS-1:0] lookup_hit;
  logic [IDX_W-1:0] lookup_idx[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign alloc_req[b] = alloc[b].req;
    assign alloc_wr[b] = alloc[b].wr_valid;
    assign alloc_wr_idx[b] = alloc[b].wr_idx[IDX_W-1:0];
    assign alloc_wr_addr[b] = alloc[b].wr_addr;
    assign alloc_wr_data[b] = alloc[b].wr_data;
    assign alloc_wr_poison[b] = alloc[b].wr_poison;
    assign alloc[b].gnt = gnt[b];
    assign alloc[b].idx = WBB_W'(gnt_idx[b]);
    assign lookup_addr[b] = lookup[b].addr;
    assign lookup[b].wbb_hit = lookup_hit[b];
    assign lookup[b].wbb_idx = WBB_W'(lookup_idx[b]);
  end

  // a bank keeps one claim or staged write at a time, so one staging line a bank is enough
  logic [NUM_BANKS-1:0] claim_q;
  logic [NUM_BANKS-1:0] stage_q;
  logic [IDX_W-1:0] stage_idx_q[NUM_BANKS];
  line_t stage_data_q[NUM_BANKS];
  logic [NUM_BANKS-1:0] stage_poison_q;

  // claims, distinct entries for the banks of one cycle
  logic [ENTRIES-1:0] free_vec;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) free_vec[e] = (st_q[e] == W_FREE);
  end

  always_comb begin
    logic [ENTRIES-1:0] avail;
    avail = free_vec;
    for (int b = 0; b < NUM_BANKS; b++) begin
      gnt[b] = 1'b0;
      gnt_idx[b] = '0;
      for (int e = ENTRIES - 1; e >= 0; e--) begin
        if (avail[e]) gnt_idx[b] = IDX_W'(e);
      end
      if (alloc_req[b] && !claim_q[b] && !stage_q[b] && avail != '0) begin
        gnt[b] = 1'b1;
        avail[gnt_idx[b]] = 1'b0;
      end
    end
  end

  // lookups over entries whose address is known, and over writes arriving now
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      lookup_hit[b] = 1'b0;
      lookup_idx[b] = '0;
      for (int e = ENTRIES - 1; e >= 0; e--) begin
        if ((st_q[e] == W_STAGED || st_q[e] == W_PUTM || st_q[e] == W_SENDING ||
             st_q[e] == W_WAIT) && addr_q[e] == lookup_addr[b]) begin
          lookup_hit[b] = 1'b1;
          lookup_idx[b] = IDX_W'(e);
        end
      end
      for (int w = 0; w < NUM_BANKS; w++) begin
        if (alloc_wr[w] && alloc_wr_addr[w] == lookup_addr[b]) begin
          lookup_hit[b] = 1'b1;
          lookup_idx[b] = alloc_wr_idx[w];
        end
      end
    end
  end

  // one macro port: forward reads, then staged writes, then PutM reads
  logic fwd_pend_q;
  logic [IDX_W-1:0] fwd_idx_q;
  line_addr_t fwd_addr_q;
  logic fwd_want;
  logic [IDX_W-1:0] fwd_idx;
  logic [ENTRIES-1:0] fwd_sel;
  logic [ENTRIES-1:0] fwd_sel_q;
  logic [ENTRIES-1:0] staged_vec;
  logic [ENTRIES-1:0] live_vec;
  logic [ENTRIES-1:0] held_vec;
  logic fwd_ready;
  logic fwd_live_q;
  logic do_fwd;
  logic do_write;
  bank_t write_bank;
  logic [ENTRIES-1:0] putm_vec;
  logic [IDX_W-1:0] putm_pick;
  logic putm_any;
  logic do_putm;
  logic out_valid_q;
  logic [IDX_W-1:0] out_idx_q;
  logic out_load_q;
  logic fwd_rsp_q;
  logic ram_en;
  logic ram_we;
  logic [IDX_W-1:0] ram_addr;
  logic [BUF_W-1:0] ram_rdata;

  assign fwd_want = rd.req || fwd_pend_q;
  assign fwd_idx  = rd.req ? rd.idx[IDX_W-1:0] : fwd_idx_q;

  // the entry's state is read through its one-hot select
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      fwd_sel[e] = (fwd_idx == IDX_W'(e));
      staged_vec[e] = (st_q[e] == W_STAGED);
      live_vec[e] = (st_q[e] == W_PUTM || st_q[e] == W_SENDING || st_q[e] == W_WAIT);
      held_vec[e] = (addr_q[e] == fwd_addr_q);
    end
  end

  assign fwd_ready = (fwd_sel & staged_vec) == '0;
  assign do_fwd = fwd_want && fwd_ready;

  always_comb begin
    write_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (stage_q[b]) write_bank = BANK_W'(b);
    end
  end

  assign do_write = !do_fwd && (stage_q != '0);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) putm_vec[e] = (st_q[e] == W_PUTM);
  end

  bd_rr_arb #(
      .N(ENTRIES)
  ) u_putm_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(putm_vec),
      .advance(do_putm),
      // verilator lint_off PINCONNECTEMPTY
      // the index is enough, the one-hot grant is not used
      .gnt(),
      // verilator lint_on PINCONNECTEMPTY
      .gnt_idx(putm_pick),
      .gnt_valid(putm_any)
  );

  // the output register is free once its PutM leaves
  assign do_putm = !do_fwd && !do_write && putm_any && !out_valid_q && !out_load_q;

  always_comb begin
    ram_en   = do_fwd || do_write || do_putm;
    ram_we   = do_write;
    ram_addr = do_fwd ? fwd_idx : do_write ? stage_idx_q[write_bank] : putm_pick;
  end

  bd_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH(BUF_W)
  ) u_buf (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata({stage_poison_q[write_bank], stage_data_q[write_bank]}),
      .rdata(ram_rdata)
  );

  // Forward read answers the cycle after the macro read. The entry may have been retired and
  // claimed again since the lookup, so it hits only if it was live at the read and holds the line.
  // A live entry is never written in the cycle of its read, so its address can be compared late.
  assign rd.rsp_valid = fwd_rsp_q;
  assign rd.hit = fwd_rsp_q && fwd_live_q && ((fwd_sel_q & held_vec) != '0);
  assign rd.data = ram_rdata[LINE_W-1:0];
  assign rd.poison = ram_rdata[LINE_W];

  // PutM out of a register, so the port stays free while the fabric waits
  line_t out_data_q;
  logic  out_poison_q;
  logic  out_fire;

  always_comb begin
    dat_out.hdr = '0;
    dat_out.hdr.msg_type = MSG_PUTM;
    dat_out.hdr.src = node_t'(cfg.cluster_id);
    dat_out.hdr.dst = HOME_NODE;
    dat_out.hdr.addr = addr_q[out_idx_q];
    dat_out.hdr.tag.cluster = cfg.cluster_id;
    dat_out.hdr.tag.epoch = cfg.epoch;
    dat_out.hdr.tag.entry = RAC_W'(out_idx_q);
    dat_out.hdr.tag.gen = gen_q[out_idx_q];
    dat_out.hdr.dirty = 1'b1;
  end

  assign dat_out.valid = out_valid_q;
  assign dat_out.data = out_data_q;
  assign dat_out.poison = out_poison_q;
  assign out_fire = dat_out.valid && dat_out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_load_q <= 1'b0;
      out_idx_q <= '0;
      out_data_q <= '0;
      out_poison_q <= 1'b0;
      fwd_pend_q <= 1'b0;
      fwd_idx_q <= '0;
      fwd_sel_q <= '0;
      fwd_addr_q <= '0;
      fwd_live_q <= 1'b0;
      fwd_rsp_q <= 1'b0;
    end else begin
      out_load_q <= do_putm;
      if (do_putm) out_idx_q <= putm_pick;
      if (out_load_q) begin
        out_valid_q  <= 1'b1;
        out_data_q   <= ram_rdata[LINE_W-1:0];
        out_poison_q <= ram_rdata[LINE_W];
      end else if (out_fire) out_valid_q <= 1'b0;
      fwd_pend_q <= fwd_want && !do_fwd;
      if (rd.req) fwd_idx_q <= rd.idx[IDX_W-1:0];
      if (rd.req) fwd_addr_q <= rd.addr;
      fwd_sel_q  <= fwd_sel;
      fwd_live_q <= do_fwd && ((fwd_sel & live_vec) != '0);
      fwd_rsp_q  <= do_fwd;
    end
  end

  // WbAck check, each entry against its own fields
  logic [IDX_W-1:0] ack_idx;
  logic [ENTRIES-1:0] ack_sel;
  logic [ENTRIES-1:0] ack_gen_ok;
  logic [ENTRIES-1:0] ack_addr_bad;
  logic [ENTRIES-1:0] ack_waiting;
  line_addr_t ack_addr;
  syndrome_e ack_syn;
  logic ack_take;

  assign ack_idx = rsp_in.hdr.tag.entry[IDX_W-1:0];

  always_comb begin
    ack_addr = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      ack_sel[e] = (rsp_in.hdr.tag.entry == RAC_W'(e));
      ack_gen_ok[e] = (rsp_in.hdr.tag.gen == gen_q[e]);
      ack_addr_bad[e] = (st_q[e] != W_CLAIM) && (rsp_in.hdr.addr != addr_q[e]);
      ack_waiting[e] = (st_q[e] == W_WAIT);
      ack_addr = ack_addr | (addr_q[e] & {LINE_ADDR_W{ack_sel[e]}});
    end
  end

  always_comb begin
    if ((ack_sel & ~free_vec) == '0) ack_syn = SYN_NO_ENTRY;
    else if ((ack_sel & ack_gen_ok) == '0 || rsp_in.hdr.tag.attempt != '0) ack_syn = SYN_STALE_TAG;
    else if ((ack_sel & ack_addr_bad) != '0) ack_syn = SYN_ADDR_MISMATCH;
    else if ((ack_sel & ack_waiting) == '0 || rsp_in.hdr.msg_type != MSG_WBACK)
      ack_syn = SYN_UNEXPECTED;
    else ack_syn = SYN_NONE;
  end

  assign ack_take = rsp_in.valid && (ack_syn == SYN_NONE);
  assign rsp_in.ready = 1'b1;

  // entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        st_q[e]   <= W_FREE;
        gen_q[e]  <= '0;
        addr_q[e] <= '0;
      end
      claim_q <= '0;
      stage_q <= '0;
      stage_poison_q <= '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        stage_idx_q[b]  <= '0;
        stage_data_q[b] <= '0;
      end
    end else begin
      if (do_write) begin
        stage_q[write_bank] <= 1'b0;
        st_q[stage_idx_q[write_bank]] <= W_PUTM;
      end

      if (do_putm) st_q[putm_pick] <= W_SENDING;
      if (out_fire) st_q[out_idx_q] <= W_WAIT;

      if (ack_take) st_q[ack_idx] <= W_FREE;

      for (int b = 0; b < NUM_BANKS; b++) begin
        if (gnt[b]) begin
          claim_q[b] <= 1'b1;
          st_q[gnt_idx[b]] <= W_CLAIM;
          gen_q[gnt_idx[b]] <= gen_q[gnt_idx[b]] + 1'b1;
        end
        if (alloc_wr[b]) begin
          claim_q[b] <= 1'b0;
          stage_q[b] <= 1'b1;
          stage_idx_q[b] <= alloc_wr_idx[b];
          stage_data_q[b] <= alloc_wr_data[b];
          stage_poison_q[b] <= alloc_wr_poison[b];
          st_q[alloc_wr_idx[b]] <= W_STAGED;
          addr_q[alloc_wr_idx[b]] <= alloc_wr_addr[b];
        end
      end
    end
  end

  // retirement wakes the requests waiting on the line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake.wbb_retire <= 1'b0;
      wake.wbb_retire_addr <= '0;
    end else begin
      wake.wbb_retire <= ack_take;
      if (ack_take) wake.wbb_retire_addr <= ack_addr;
    end
  end

  // error report
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid <= 1'b0;
      err.rec   <= '0;
    end else begin
      err.valid <= rsp_in.valid && (ack_syn != SYN_NONE);
      err.rec.syndrome <= ack_syn;
      err.rec.source <= ERR_SRC_WBB;
      err.rec.msg_type <= rsp_in.hdr.msg_type;
      err.rec.src_node <= rsp_in.hdr.src;
      err.rec.core <= '0;
      err.rec.addr <= rsp_in.hdr.addr;
    end
  end

endmodule
