// protocol-model lemmas checked on the bank pipeline
module bd_lemma_chk
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic p2_valid,
    input pass_t p2_pass,
    input logic p2_hit,
    input dir_entry_t p2_hit_entry
);

  logic  wb_pass;
  core_t writer;

  assign wb_pass = p2_valid && (p2_pass.kind == PASS_WB);
  assign writer  = p2_pass.trk[TRK_W-1:TXN_ID_W];

  // an L1 write-back implies its cluster holds the line exclusive, with that core as owner
  a_wb_owner_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_pass |-> p2_hit && (p2_hit_entry.state inside {CL_E, CL_M}) && p2_hit_entry.l1_excl &&
      (p2_hit_entry.sharers == (core_vec_t'(1) << writer)))
  else
    $error(
        "lemma: WbData from core %0d for line %h while the cluster holds it %s",
        writer,
        p2_pass.addr,
        p2_hit_entry.state.name()
    );

endmodule

bind bd_bank bd_lemma_chk u_lemma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .p2_valid(pipe.p2_valid && !pipe.p2_dead),
    .p2_pass(pipe.p2_pass),
    .p2_hit(pipe.p2_hit),
    .p2_hit_entry(pipe.p2_hit_entry)
);
