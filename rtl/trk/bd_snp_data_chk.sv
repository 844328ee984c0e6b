module bd_snp_data_chk
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_CORES-1:0] take,
    input logic wr_valid,
    input trk_idx_t wr_entry,
    input core_t wr_core,
    input logic rd_valid,
    input trk_idx_t rd_entry,
    input logic load_valid,
    input bank_t load_bank,
    input logic load_data
);

  // A core's message can be written once, from the cycle after its handshake
  // until the cycle of the next one. A flag stays unknown until the core's
  // first handshake, so a write before it fails too.
  logic [NUM_CORES-1:0] unwritten_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (take[c]) unwritten_q[c] <= 1'b1;
      else if (wr_valid && wr_core == core_t'(c)) unwritten_q[c] <= 1'b0;
    end
  end

  // controls known when valid
  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !$isunknown(
      {wr_entry, wr_core}
  ))
  else $error("snoop data write to entry %b from core %b", $sampled(wr_entry), $sampled(wr_core));

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> !$isunknown(rd_entry))
  else $error("snoop data read of entry %b", $sampled(rd_entry));

  a_load_known :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> !$isunknown(
      {load_bank, load_data}
  ))
  else $error("snoop data load of bank %b, data %b", $sampled(load_bank), $sampled(load_data));

  // the read data is there in the cycle after the read only
  a_load_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> $past(rd_valid))
  else $error("snoop data load of bank %0d with no read before", $sampled(load_bank));

  a_write_captured :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> unwritten_q[wr_core])
  else $error("snoop data write from core %0d with no new message", $sampled(wr_core));

  // The regfile returns the old line on a read of the line written in the same
  // cycle, so a pass that carries data must not read its line in that cycle.
  a_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && wr_valid && rd_entry == wr_entry |=> !(load_valid && load_data))
  else $error("snoop data line %0d read for data as it was written", $past(wr_entry));

endmodule

bind bd_snp_data bd_snp_data_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .take(take),
    .wr_valid(ctl.wr_valid),
    .wr_entry(ctl.wr_entry),
    .wr_core(ctl.wr_core),
    .rd_valid(ctl.rd_valid),
    .rd_entry(ctl.rd_entry),
    .load_valid(ctl.load_valid),
    .load_bank(ctl.load_bank),
    .load_data(ctl.load_data)
);
