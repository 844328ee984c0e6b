module bd_core_egress_chk
  import bd_pkg::*;
#(
    localparam int NUM_WRITERS = NUM_BANKS + 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CORES-1:0][RSP_LINES-1:0][1:0] slot_state_q,
    input logic [NUM_WRITERS-1:0] rsv_valid,
    input core_t [NUM_WRITERS-1:0] rsv_core,
    input logic [NUM_WRITERS-1:0] rsv_grant,
    input logic [NUM_WRITERS-1:0][RSP_SLOT_W-1:0] rsv_slot,
    input logic [NUM_WRITERS-1:0] wr_valid,
    input core_t [NUM_WRITERS-1:0] wr_core,
    input logic [NUM_WRITERS-1:0][RSP_SLOT_W-1:0] wr_slot,
    input logic [NUM_WRITERS-1:0] cancel_valid,
    input core_t [NUM_WRITERS-1:0] cancel_core,
    input logic [NUM_WRITERS-1:0][RSP_SLOT_W-1:0] cancel_slot,
    input logic [NUM_CORES-1:0] core_rsp_valid,
    input logic [NUM_CORES-1:0] core_rsp_ready,
    input logic [NUM_CORES-1:0][2:0] core_rsp_op,
    input logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_rsp_id,
    input logic [NUM_CORES-1:0][PA_W-1:0] core_rsp_addr,
    input logic [NUM_CORES-1:0] core_rsp_beat,
    input logic [NUM_CORES-1:0][BEAT_W-1:0] core_rsp_data,
    input logic [NUM_CORES-1:0] core_rsp_poison,
    input logic [NUM_CORES-1:0] core_snp_valid,
    input logic [NUM_CORES-1:0] core_snp_ready,
    input logic [NUM_CORES-1:0] core_snp_op,
    input logic [NUM_CORES-1:0][PA_W-1:0] core_snp_addr,
    input logic [NUM_CORES-1:0][SNP_TAG_W-1:0] core_snp_tag,
    input logic [NUM_CORES-1:0] rsp_full,
    input logic [NUM_CORES-1:0] line_pop,
    input logic [NUM_CORES-1:0][RSP_SLOT_W-1:0] line_slot
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] RESERVED = 2'd1;
  localparam logic [1:0] WRITTEN = 2'd2;
  localparam int RAC = NUM_WRITERS - 1;

  // cover counts, read by the unit test
  int   bank_slot_hits = 0;
  int   rac_slot_hits = 0;
  int   full_asked_hits = 0;

  // two writers never claim or fill one slot in a cycle
  logic slot_clash;

  always_comb begin
    slot_clash = 1'b0;
    for (int a = 0; a < NUM_WRITERS; a++) begin
      for (int b = a + 1; b < NUM_WRITERS; b++) begin
        if (rsv_grant[a] && rsv_grant[b] && rsv_core[a] == rsv_core[b] && rsv_slot[a] == rsv_slot[b])
          slot_clash = 1'b1;
        if (wr_valid[a] && wr_valid[b] && wr_core[a] == wr_core[b] && wr_slot[a] == wr_slot[b])
          slot_clash = 1'b1;
      end
    end
  end

  a_no_slot_clash :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_clash);

  for (genvar w = 0; w < NUM_WRITERS; w++) begin : g_writer
    a_grant_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsv_grant[w] |-> rsv_valid[w] && (slot_state_q[rsv_core[w]][rsv_slot[w]] == FREE));
    a_write_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[w] |-> slot_state_q[wr_core[w]][wr_slot[w]] == RESERVED ||
        (w == RAC && rsv_grant[w] && rsv_core[w] == wr_core[w] && rsv_slot[w] == wr_slot[w]));
    a_cancel_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        cancel_valid[w] |-> slot_state_q[cancel_core[w]][cancel_slot[w]] == RESERVED);
  end

  // Every slot runs free, reserved, written once, read once and free again,
  // or free, reserved, given back. A slot is never claimed while it is in use,
  // so a core never has more lines than its buffer holds.
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_slot_core
    logic [RSP_LINES-1:0] in_use;

    for (genvar s = 0; s < RSP_LINES; s++) begin : g_use
      assign in_use[s] = slot_state_q[c][s] != FREE;
    end

    a_full :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_full[c] == (&in_use));

    a_leave_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        line_pop[c] |-> slot_state_q[c][line_slot[c]] == WRITTEN);

    for (genvar s = 0; s < RSP_LINES; s++) begin : g_slot
      logic claim;
      logic write;
      logic give_back;
      logic read;

      always_comb begin
        claim = 1'b0;
        write = 1'b0;
        give_back = 1'b0;
        for (int w = 0; w < NUM_WRITERS; w++) begin
          claim |= rsv_grant[w] && rsv_core[w] == core_t'(c) && rsv_slot[w] == RSP_SLOT_W'(s);
          write |= wr_valid[w] && wr_core[w] == core_t'(c) && wr_slot[w] == RSP_SLOT_W'(s);
          give_back |= cancel_valid[w] && cancel_core[w] == core_t'(c) &&
              cancel_slot[w] == RSP_SLOT_W'(s);
        end
      end

      assign read = line_pop[c] && line_slot[c] == RSP_SLOT_W'(s);

      a_reserved_until_used :
      assert property (@(posedge clk) disable iff (!rst_n)
          claim && !write |=> (slot_state_q[c][s] == RESERVED && !claim && !read) until
          (write || give_back));

      a_written_until_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          write |=> (slot_state_q[c][s] == WRITTEN && !claim && !write && !give_back) until_with
          read);

      // |-> ##1 rather than |=>, because the coverage simulator gives every instance of
      // a |=> one copy of the antecedent when it names a signal of the generate block
      a_free_after_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          read || give_back |-> ##1 slot_state_q[c][s] == FREE);

      if (c == 0 && s == 0) begin : g_cover
        c_bank_slot :
        cover property (@(posedge clk) disable iff (!rst_n)
            claim && !rsv_grant[RAC] ##1 !write [* 1: $] ##1 write ##1 !read [* 1: $] ##1 read)
          bank_slot_hits++;

        c_rac_same_cycle :
        cover property (@(posedge clk) disable iff (!rst_n)
            claim && write && wr_valid[RAC] ##[1:$] read)
          rac_slot_hits++;
      end
    end
  end

  c_full_asked :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsp_full[0] && rsv_valid[0] && rsv_core[0] == '0)
    full_asked_hits++;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic data_op;

    assign data_op = core_rsp_op[c] inside {RSP_DATAS, RSP_DATAE, RSP_DATAM};

    a_rsp_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (core_rsp_valid[c] && !core_rsp_ready[c]) |=> core_rsp_valid[c] &&
        $stable(
        core_rsp_op[c]
    ) && $stable(
        core_rsp_id[c]
    ) && $stable(
        core_rsp_addr[c]
    ) && $stable(
        core_rsp_beat[c]
    ) && $stable(
        core_rsp_data[c]
    ) && $stable(
        core_rsp_poison[c]
    ));
    a_rsp_second_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        (core_rsp_valid[c] && core_rsp_ready[c] && data_op && !core_rsp_beat[c]) |=>
        core_rsp_valid[c] && core_rsp_beat[c] && $stable(
        core_rsp_id[c]
    ) && $stable(
        core_rsp_addr[c]
    ) && $stable(
        core_rsp_op[c]
    ));
    a_rsp_one_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        (core_rsp_valid[c] && !data_op) |-> !core_rsp_beat[c]);
    a_rsp_line_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_rsp_valid[c] |-> core_rsp_addr[c][LINE_OFFSET_W-1:0] == '0);
    a_snp_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (core_snp_valid[c] && !core_snp_ready[c]) |=> core_snp_valid[c] &&
        $stable(
        core_snp_op[c]
    ) && $stable(
        core_snp_addr[c]
    ) && $stable(
        core_snp_tag[c]
    ));
  end

endmodule

bind bd_core_egress bd_core_egress_chk u_core_egress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_state_q(u_buffer.slot_state_q),
    .rsv_valid(rsv_valid),
    .rsv_core(rsv_core),
    .rsv_grant(u_buffer.rsv_grant),
    .rsv_slot(u_buffer.rsv_slot),
    .wr_valid(wr_valid),
    .wr_core(wr_core),
    .wr_slot(wr_slot),
    .cancel_valid(cancel_valid),
    .cancel_core(cancel_core),
    .cancel_slot(cancel_slot),
    .core_rsp_valid(core_rsp_valid),
    .core_rsp_ready(core_rsp_ready),
    .core_rsp_op(core_rsp_op),
    .core_rsp_id(core_rsp_id),
    .core_rsp_addr(core_rsp_addr),
    .core_rsp_beat(core_rsp_beat),
    .core_rsp_data(core_rsp_data),
    .core_rsp_poison(core_rsp_poison),
    .core_snp_valid(core_snp_valid),
    .core_snp_ready(core_snp_ready),
    .core_snp_op(core_snp_op),
    .core_snp_addr(core_snp_addr),
    .core_snp_tag(core_snp_tag),
    .rsp_full(rsp_full),
    .line_pop(line_pop),
    .line_slot(line_slot)
);
