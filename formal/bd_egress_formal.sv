module bd_egress_formal #(
    parameter  int NUM_CORES   = 2,
    parameter  int CORE_W      = 1,
    parameter  int NUM_BANKS   = 2,
    parameter  int LINES       = 2,
    parameter  int LINE_W      = 2,
    localparam int NUM_WRITERS = NUM_BANKS + 1,
    localparam int SLOT_W      = $clog2(LINES),
    localparam int RANK_W      = $clog2(LINES + 1),
    localparam int OWNER_W     = $clog2(NUM_WRITERS)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_WRITERS-1:0] rsv_valid,
    input logic [NUM_WRITERS-1:0][CORE_W-1:0] rsv_core,
    input logic [NUM_WRITERS-1:0] wr_valid,
    input logic [NUM_WRITERS-1:0][CORE_W-1:0] wr_core,
    input logic [NUM_WRITERS-1:0][SLOT_W-1:0] wr_slot,
    input logic [NUM_WRITERS-1:0][LINE_W-1:0] wr_line,
    input logic [NUM_WRITERS-1:0] cancel_valid,
    input logic [NUM_WRITERS-1:0][CORE_W-1:0] cancel_core,
    input logic [NUM_WRITERS-1:0][SLOT_W-1:0] cancel_slot,
    input logic direct_two_beat,
    input logic [NUM_CORES-1:0] out_pop
);

  localparam int RAC = NUM_BANKS;
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] RESERVED = 2'd1;
  localparam logic [1:0] WRITTEN = 2'd2;

  logic [NUM_CORES-1:0] rsp_full;
  logic [NUM_WRITERS-1:0] grant;
  logic [NUM_WRITERS-1:0][SLOT_W-1:0] grant_slot;
  logic [NUM_CORES-1:0] out_valid;
  logic [NUM_CORES-1:0][LINE_W-1:0] out_line;
  logic [NUM_CORES-1:0][SLOT_W-1:0] out_slot;

  bd_rsp_buffer #(
      .NUM_CORES(NUM_CORES),
      .CORE_W(CORE_W),
      .NUM_BANKS(NUM_BANKS),
      .LINES(LINES),
      .LINE_W(LINE_W)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .rsp_full(rsp_full),
      .rsv_valid(rsv_valid),
      .rsv_core(rsv_core),
      .grant(grant),
      .grant_slot(grant_slot),
      .wr_valid(wr_valid),
      .wr_core(wr_core),
      .wr_slot(wr_slot),
      .wr_line(wr_line),
      .direct_two_beat(direct_two_beat),
      .cancel_valid(cancel_valid),
      .cancel_core(cancel_core),
      .cancel_slot(cancel_slot),
      .out_valid(out_valid),
      .out_line(out_line),
      .out_slot(out_slot),
      .out_pop(out_pop)
  );

  // start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_n);

  // reference: state, owner, line and age rank of every slot
  logic [NUM_CORES-1:0][LINES-1:0][1:0] state_q;
  logic [NUM_CORES-1:0][LINES-1:0][OWNER_W-1:0] owner_q;
  logic [NUM_CORES-1:0][LINES-1:0][LINE_W-1:0] line_q;
  logic [NUM_CORES-1:0][LINES-1:0][RANK_W-1:0] rank_q;
  logic [NUM_BANKS-1:0] asked_q;
  logic [NUM_BANKS-1:0][CORE_W-1:0] asked_core_q;

  // claims seen by the writers in this cycle: a bank's grant answers its
  // ask of the cycle before, the RAC's its ask of this cycle
  logic [NUM_WRITERS-1:0] claim;
  logic [NUM_WRITERS-1:0][CORE_W-1:0] claim_core;
  logic [NUM_CORES-1:0][LINES-1:0] bank_claimed;
  logic [NUM_CORES-1:0][LINES-1:0] claimed;
  logic clash;

  always_comb begin
    claim = grant;
    for (int w = 0; w < NUM_WRITERS; w++) begin
      claim_core[w] = (w == RAC) ? rsv_core[w] : asked_core_q[w%NUM_BANKS];
    end
    bank_claimed = '0;
    claimed = '0;
    clash = 1'b0;
    for (int w = 0; w < NUM_WRITERS; w++) begin
      if (claim[w]) begin
        if (claimed[claim_core[w]][grant_slot[w]]) clash = 1'b1;
        claimed[claim_core[w]][grant_slot[w]] = 1'b1;
        if (w != RAC) bank_claimed[claim_core[w]][grant_slot[w]] = 1'b1;
      end
    end
  end

  // writers keep to the protocol: a writer writes or gives back only a slot
  // it holds, and the RAC may write the slot of its grant at once
  always_comb begin
    if (started_q && rst_n) begin
      for (int w = 0; w < NUM_WRITERS; w++) begin
        // a slot number past the last line names no slot (lines not a power of two)
        if (wr_valid[w]) assume (int'(wr_slot[w]) < LINES);
        if (cancel_valid[w]) assume (int'(cancel_slot[w]) < LINES);
        if (wr_valid[w])
          assume ((state_q[wr_core[w]][wr_slot[w]] == RESERVED &&
                   owner_q[wr_core[w]][wr_slot[w]] == OWNER_W'(w)) ||
                  (w == RAC && claim[w] && claim_core[w] == wr_core[w] &&
                   grant_slot[w] == wr_slot[w]));
        if (cancel_valid[w])
          assume (state_q[cancel_core[w]][cancel_slot[w]] == RESERVED &&
                  owner_q[cancel_core[w]][cancel_slot[w]] == OWNER_W'(w));
        if (wr_valid[w] && cancel_valid[w])
          assume (wr_core[w] != cancel_core[w] || wr_slot[w] != cancel_slot[w]);
      end
      // the egress takes a line out only after its first beat, so never in a bypass cycle
      for (int c = 0; c < NUM_CORES; c++) begin
        logic written;
        written = 1'b0;
        for (int s = 0; s < LINES; s++) if (state_q[c][s] == WRITTEN) written = 1'b1;
        if (out_pop[c]) assume (written);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked_q <= '0;
    end else begin
      asked_q <= rsv_valid[NUM_BANKS-1:0];
    end
    asked_core_q <= rsv_core[NUM_BANKS-1:0];
  end

  // reference update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= '0;
      owner_q <= '0;
      rank_q  <= '0;
      line_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        int younger;
        younger = 0;
        for (int s = 0; s < LINES; s++) begin
          if (state_q[c][s] == WRITTEN && !(out_pop[c] && out_slot[c] == SLOT_W'(s))) younger++;
        end
        for (int s = 0; s < LINES; s++) begin
          if (out_pop[c] && state_q[c][s] == WRITTEN && out_slot[c] != SLOT_W'(s))
            rank_q[c][s] <= rank_q[c][s] - 1'b1;
        end
        if (out_pop[c]) state_q[c][out_slot[c]] <= FREE;
        for (int w = 0; w < NUM_WRITERS; w++) begin
          if (claim[w] && claim_core[w] == CORE_W'(c)) begin
            state_q[c][grant_slot[w]] <= RESERVED;
            owner_q[c][grant_slot[w]] <= OWNER_W'(w);
          end
          if (cancel_valid[w] && cancel_core[w] == CORE_W'(c)) state_q[c][cancel_slot[w]] <= FREE;
        end
        // lines written in one cycle rank the RAC's first
        for (int k = 0; k < NUM_WRITERS; k++) begin
          int w;
          w = (k == 0) ? RAC : k - 1;
          if (wr_valid[w] && wr_core[w] == CORE_W'(c)) begin
            state_q[c][wr_slot[w]] <= WRITTEN;
            line_q[c][wr_slot[w]]  <= wr_line[w];
            rank_q[c][wr_slot[w]]  <= RANK_W'(younger);
            younger++;
          end
        end
      end
    end
  end

  // properties
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // a grant answers an ask and names a slot that is free, once
      assert (!clash);
      assert (grant[RAC] -> rsv_valid[RAC]);
      for (int b = 0; b < NUM_BANKS; b++) assert (grant[b] -> asked_q[b]);
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int s = 0; s < LINES; s++) if (claimed[c][s]) assert (state_q[c][s] == FREE);
      end

      for (int c = 0; c < NUM_CORES; c++) begin
        logic any_free;
        logic any_written;
        logic direct;
        any_free = 1'b0;
        any_written = 1'b0;
        for (int s = 0; s < LINES; s++) begin
          if (state_q[c][s] == FREE && !bank_claimed[c][s]) any_free = 1'b1;
          if (state_q[c][s] == WRITTEN) any_written = 1'b1;
        end
        // full exactly when no slot is left, counting bank grants now seen
        assert (rsp_full[c] == !any_free);
        // The line that leaves is the oldest written, with what was written. With
        // none written, a data line the RAC writes is shown in its write cycle.
        direct = wr_valid[RAC] && wr_core[RAC] == CORE_W'(c) && direct_two_beat;
        assert (out_valid[c] == (any_written || direct));
        if (any_written) begin
          assert (state_q[c][out_slot[c]] == WRITTEN);
          assert (rank_q[c][out_slot[c]] == '0);
          assert (out_line[c] == line_q[c][out_slot[c]]);
        end else if (direct) begin
          assert (out_slot[c] == wr_slot[RAC]);
          assert (out_line[c] == wr_line[RAC]);
        end
      end
    end
  end

  // reachability
  logic written_0;

  always_comb begin
    written_0 = 1'b0;
    for (int s = 0; s < LINES; s++) if (state_q[0][s] == WRITTEN) written_0 = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (rsp_full[0] && rsv_valid[0] && rsv_core[0] == '0);
      cover (out_pop[0] && rank_q[0][out_slot[0]] == '0 && owner_q[0][out_slot[0]] == OWNER_W'(1) &&
             state_q[0] == {LINES{WRITTEN}});
      cover (wr_valid[RAC] && claim[RAC] && rsp_full[0] == 1'b0 && state_q[0][0] == WRITTEN &&
             wr_slot[RAC] == SLOT_W'(LINES - 1) && wr_core[RAC] == '0);
      cover (wr_valid[RAC] && wr_valid[0] && wr_core[RAC] == '0 && wr_core[0] == '0 &&
             direct_two_beat && !written_0 && !out_pop[0]);
    end
  end

endmodule
