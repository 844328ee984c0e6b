module bd_snp_data
  import bd_pkg::*;
(
    input logic clk,
    // verilator lint_off UNUSEDSIGNAL
    // the buffer keeps no control state, and only its checker reads the reset
    input logic rst_n,
    // verilator lint_on UNUSEDSIGNAL
    bd_srsp_if.mon srsp[NUM_CORES],
    bd_snp_data_if.data ctl,
    output line_t pass_data[NUM_BANKS]
);

  logic [NUM_CORES-1:0] take;
  line_t captured[NUM_CORES];
  line_t read_line;

  // capture on every handshake
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    line_t line_q;

    assign take[c] = srsp[c].valid && srsp[c].ready;

    always_ff @(posedge clk) begin
      if (take[c]) line_q <= srsp[c].srsp.data;
    end

    assign captured[c] = line_q;
  end

  // line store, one line per tracker entry
  bd_ram_1r1w #(
      .DEPTH(NUM_TRK),
      .WIDTH(LINE_W)
  ) u_lines (
      .clk  (clk),
      .ren  (ctl.rd_valid),
      .raddr(ctl.rd_entry),
      .rdata(read_line),
      .wen  (ctl.wr_valid),
      .waddr(ctl.wr_entry),
      .wdata(captured[ctl.wr_core])
  );

  // pass data of each bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    always_ff @(posedge clk) begin
      if (ctl.load_valid && ctl.load_bank == bank_t'(b)) begin
        pass_data[b] <= ctl.load_data ? read_line : '0;
      end
    end
  end

endmodule
