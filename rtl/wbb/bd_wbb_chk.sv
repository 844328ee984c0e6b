module bd_wbb_chk
  import bd_pkg::*;
#(
    parameter  int ENTRIES = NUM_WBB,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_BANKS-1:0] gnt,
    input logic [IDX_W-1:0] gnt_idx[NUM_BANKS],
    input logic alloc_req[NUM_BANKS],
    input logic alloc_wr[NUM_BANKS],
    input logic [IDX_W-1:0] alloc_wr_idx[NUM_BANKS],
    input line_addr_t alloc_wr_addr[NUM_BANKS],
    input line_t alloc_wr_data[NUM_BANKS],
    input logic alloc_wr_poison[NUM_BANKS],
    input logic [NUM_BANKS-1:0] claim_q,
    input logic [ENTRIES-1:0] free_vec,
    input logic rd_req,
    input wbb_idx_t rd_idx,
    input line_addr_t rd_addr,
    input logic rd_rsp_valid,
    input logic rd_hit,
    input line_t rd_data,
    input logic rd_poison,
    input logic dat_valid,
    input logic dat_ready,
    input fab_hdr_t dat_hdr,
    input line_t dat_data,
    input logic dat_poison,
    input logic rsp_in_valid,
    input fab_hdr_t rsp_in_hdr,
    input logic rsp_in_ready,
    input logic retire,
    input logic err_valid,
    input err_src_e err_source,
    input syndrome_e err_syndrome
);

  // forward reads outstanding
  logic [1:0] reads_q;

  always_ff @(posedge clk) begin
    if (!rst_n) reads_q <= '0;
    else reads_q <= reads_q + 2'(rd_req) - 2'(rd_rsp_valid);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_gnt_on_req :
    assert property (@(posedge clk) disable iff (!rst_n) gnt[b] |-> alloc_req[b]);

    a_wr_after_claim :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_wr[b] |-> claim_q[b]);

    for (genvar c = b + 1; c < NUM_BANKS; c++) begin : g_other
      a_gnt_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        gnt[b] && gnt[c] |-> gnt_idx[b] != gnt_idx[c]);
    end
  end

  a_putm_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_valid && !dat_ready |=> dat_valid && $stable(
      dat_hdr
  ) && $stable(
      dat_data
  ) && $stable(
      dat_poison
  ));

  a_putm_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_valid |-> dat_hdr.msg_type == MSG_PUTM && dat_hdr.dst == HOME_NODE && dat_hdr.dirty);

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> reads_q != '0);

  a_hit_answered :
  assert property (@(posedge clk) disable iff (!rst_n) rd_hit |-> rd_rsp_valid);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> reads_q == '0 || rd_rsp_valid);

  a_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_in_ready);

  a_retire_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(retire));

  a_err_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_valid |-> err_source == ERR_SRC_WBB && err_syndrome != SYN_NONE);

  // reference: each entry's generation, and the line it holds from its write to its own WbAck
  logic [GEN_W-1:0] ref_gen[ENTRIES];
  logic [ENTRIES-1:0] ref_held;
  logic [ENTRIES-1:0] ref_sent;
  line_addr_t ref_addr[ENTRIES];
  line_t ref_data[ENTRIES];
  logic [ENTRIES-1:0] ref_poison;
  logic [ENTRIES-1:0] own_ack;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++)
    own_ack[e] = rsp_in_valid && rsp_in_hdr.msg_type == MSG_WBACK &&
        rsp_in_hdr.tag.entry == RAC_W'(e) && rsp_in_hdr.tag.gen == ref_gen[e] &&
        rsp_in_hdr.tag.attempt == '0 && rsp_in_hdr.addr == ref_addr[e] && ref_held[e] &&
        ref_sent[e];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_held   <= '0;
      ref_sent   <= '0;
      ref_poison <= '0;
      for (int e = 0; e < ENTRIES; e++) begin
        ref_gen[e]  <= '0;
        ref_addr[e] <= '0;
        ref_data[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (own_ack[e]) begin
          ref_held[e] <= 1'b0;
          ref_sent[e] <= 1'b0;
        end
        if (dat_valid && dat_ready && dat_hdr.tag.entry == RAC_W'(e)) ref_sent[e] <= 1'b1;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (gnt[b] && gnt_idx[b] == IDX_W'(e)) ref_gen[e] <= ref_gen[e] + 1'b1;
          if (alloc_wr[b] && alloc_wr_idx[b] == IDX_W'(e)) begin
            ref_held[e]   <= 1'b1;
            ref_addr[e]   <= alloc_wr_addr[b];
            ref_data[e]   <= alloc_wr_data[b];
            ref_poison[e] <= alloc_wr_poison[b];
          end
        end
      end
    end
  end

  // the reference at the cycle of the array read, one cycle ahead of the answer
  logic [IDX_W-1:0] read_idx_q;
  line_addr_t read_addr_q;
  logic [IDX_W-1:0] read_idx;
  line_addr_t read_addr;
  logic line_ok_q;
  line_t line_q;
  logic poison_q;

  assign read_idx  = rd_req ? rd_idx[IDX_W-1:0] : read_idx_q;
  assign read_addr = rd_req ? rd_addr : read_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_idx_q <= '0;
      read_addr_q <= '0;
      line_ok_q <= 1'b0;
      line_q <= '0;
      poison_q <= 1'b0;
    end else begin
      read_idx_q <= read_idx;
      read_addr_q <= read_addr;
      line_ok_q <= ref_held[read_idx] && ref_addr[read_idx] == read_addr;
      line_q <= ref_data[read_idx];
      poison_q <= ref_poison[read_idx];
    end
  end

  // a hit returns the line the forward asked for, from an entry that held it at the read
  a_hit_own_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_hit |-> line_ok_q && rd_data == line_q && rd_poison == poison_q);

  // an entry is freed only by its own WbAck (entry, generation, line, after its PutM)
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    a_free_own_ack :
    assert property (@(posedge clk) disable iff (!rst_n) !free_vec[e] ##1 free_vec[e] |-> $past(
        own_ack[e]
    ));
  end

endmodule

bind bd_wbb bd_wbb_chk #(
    .ENTRIES(ENTRIES)
) u_bd_wbb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gnt(gnt),
    .gnt_idx(gnt_idx),
    .alloc_req(alloc_req),
    .alloc_wr(alloc_wr),
    .alloc_wr_idx(alloc_wr_idx),
    .alloc_wr_addr(alloc_wr_addr),
    .alloc_wr_data(alloc_wr_data),
    .alloc_wr_poison(alloc_wr_poison),
    .claim_q(claim_q),
    .free_vec(free_vec),
    .rd_req(rd.req),
    .rd_idx(rd.idx),
    .rd_addr(rd.addr),
    .rd_rsp_valid(rd.rsp_valid),
    .rd_hit(rd.hit),
    .rd_data(rd.data),
    .rd_poison(rd.poison),
    .dat_valid(dat_out.valid),
    .dat_ready(dat_out.ready),
    .dat_hdr(dat_out.hdr),
    .dat_data(dat_out.data),
    .dat_poison(dat_out.poison),
    .rsp_in_valid(rsp_in.valid),
    .rsp_in_hdr(rsp_in.hdr),
    .rsp_in_ready(rsp_in.ready),
    .retire(wake.wbb_retire),
    .err_valid(err.valid),
    .err_source(err.rec.source),
    .err_syndrome(err.rec.syndrome)
);
