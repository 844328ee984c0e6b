module bd_srsp_trk_formal
  import bd_pkg::*;
  import bd_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input trk_entry_t entries[NUM_TRK],
    input logic [NUM_CORES-1:0] srsp_valid,
    input srsp_ctl_t srsp[NUM_CORES],
    input logic [NUM_CORES-1:0] slot_valid,
    input trk_idx_t slot_entry[NUM_CORES],
    input logic [NUM_TRK-1:0] served
);

  logic [NUM_CORES-1:0] srsp_ready;
  core_vec_t snp_count[NUM_TRK];
  logic [NUM_TRK-1:0] grant_ack;
  logic data_write;
  trk_idx_t data_entry;
  core_t data_core;
  logic data_poison;
  logic err_valid;
  err_rec_t err_rec;

  bd_trk_srsp u_srsp (
      .clk(clk),
      .rst_n(rst_n),
      .entries(entries),
      .srsp_valid(srsp_valid),
      .srsp(srsp),
      .srsp_ready(srsp_ready),
      .slot_valid(slot_valid),
      .slot_entry(slot_entry),
      .snp_count(snp_count),
      .served(served),
      .grant_ack(grant_ack),
      .data_write(data_write),
      .data_entry(data_entry),
      .data_core(data_core),
      .data_poison(data_poison),
      .err_valid(err_valid),
      .err_rec(err_rec)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_n);

  // Each core's message is held from its handshake until a cycle in which the port
  // is ready again, and it is checked in that cycle.
  logic [NUM_CORES-1:0] held_q;
  srsp_ctl_t msg_q[NUM_CORES];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!rst_n) begin
        held_q[c] <= 1'b0;
      end else if (srsp_valid[c] && srsp_ready[c]) begin
        held_q[c] <= 1'b1;
        msg_q[c]  <= srsp[c];
      end else if (srsp_ready[c]) begin
        held_q[c] <= 1'b0;
      end
    end
  end

  // reference check of each core's response, written from the interface rules
  logic [NUM_CORES-1:0] fire;
  logic [NUM_CORES-1:0] snoop;
  logic [NUM_CORES-1:0] data;
  logic [NUM_CORES-1:0] counts;
  logic [NUM_CORES-1:0] acks;
  logic [NUM_CORES-1:0] held;
  trk_idx_t tag_entry[NUM_CORES];
  trk_idx_t own[NUM_CORES];
  logic [NUM_TRK-1:0] count_column[NUM_CORES];

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int e = 0; e < NUM_TRK; e++) count_column[c][e] = snp_count[e][c];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      trk_entry_t target;
      trk_entry_t mine;
      fire[c] = held_q[c] && srsp_ready[c];
      snoop[c] = msg_q[c].op inside {SRSP_SNPACK, SRSP_SNPACKDATA};
      data[c] = msg_q[c].op == SRSP_SNPACKDATA;
      tag_entry[c] = msg_q[c].tag[TRK_W-1:0];
      target = entries[tag_entry[c]];
      counts[c] = snoop[c] && !msg_q[c].tag[SNP_TAG_FWD_BIT] && target.pending[c] &&
          !target.unsent[c] && !(slot_valid[c] && slot_entry[c] == tag_entry[c]) &&
          msg_q[c].addr == (target.snp_victim ? target.victim_addr : target.addr);
      own[c] = {core_t'(c), msg_q[c].id};
      mine = entries[own[c]];
      acks[c] = msg_q[c].op == SRSP_GRANTACK &&
          (mine.state == TRK_GRANTED ||
           (mine.state inside {TRK_MISS, TRK_MERGED} && served[own[c]])) &&
          mine.addr == msg_q[c].addr && !mine.release_main && !mine.release_victim;
      held[c] = msg_q[c].op == SRSP_GRANTACK && mine.addr == msg_q[c].addr && !acks[c] &&
          (mine.state == TRK_GRANTED ||
           (mine.state inside {TRK_MISS, TRK_MERGED} && served[own[c]]));
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        // a response clears exactly its own core's bit in its own entry, once
        assert (count_column[c] == ((fire[c] && counts[c]) ? (NUM_TRK'(1) << tag_entry[c]) : '0));

        // a granted or served entry's GrantAck waits until its last locks are handed on
        if (held_q[c] && held[c]) assert (!srsp_ready[c]);
        if (!held_q[c]) assert (srsp_ready[c]);

        // the intake register holds the message the reference holds
        assert (u_srsp.in_valid_q[c] == held_q[c]);
        if (held_q[c]) assert (u_srsp.in_q[c] == msg_q[c]);
      end

      for (int e = 0; e < NUM_TRK; e++) begin
        logic acked;
        acked = 1'b0;
        for (int c = 0; c < NUM_CORES; c++) begin
          if (fire[c] && acks[c] && own[c] == trk_idx_t'(e)) acked = 1'b1;
        end
        assert (grant_ack[e] == acked);
      end

      // snoop data goes to the buffer of the entry it answers, and nothing else does
      if (data_write) assert (|(fire & counts & data));
      for (int c = 0; c < NUM_CORES; c++) begin
        if (fire[c] && counts[c] && data[c]) begin
          assert (data_write && data_entry == tag_entry[c] && data_core == core_t'(c) &&
                  data_poison == |msg_q[c].poison);
        end
      end
    end
  end

  // a response that does not count is reported in the next cycle
  logic [NUM_CORES-1:0] dropped_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      dropped_q[c] <= rst_n && fire[c] && ((snoop[c] && !counts[c]) ||
                                           (msg_q[c].op == SRSP_GRANTACK && !acks[c]));
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (dropped_q[c]) assert (u_srsp.err_pending_q[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (fire[2] && counts[2] && data[2] && grant_ack[3'd5*8+1] && srsp_valid[2]);
      cover ($past(dropped_q[1]) && fire[1] && counts[1] && snoop[1]);
      cover (fire[1] && acks[1] && entries[own[1]].state == TRK_MERGED);
    end
  end

endmodule
