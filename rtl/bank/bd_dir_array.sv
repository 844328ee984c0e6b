module bd_dir_array
  import bd_pkg::*;
(
    input logic clk,
    input logic rd_en,
    input set_t rd_set,
    output dir_entry_t [NUM_WAYS-1:0] rd_entries,
    input logic wr_en,
    input set_t wr_set,
    input dir_entry_t [NUM_WAYS-1:0] wr_entries
);

  localparam int ROW_W = NUM_WAYS * DIR_ENTRY_W;

  logic [ROW_W-1:0] rdata;

  assign rd_entries = rdata;

  bd_ram_1r1w #(
      .DEPTH(NUM_SETS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk  (clk),
      .ren  (rd_en),
      .raddr(rd_set),
      .rdata(rdata),
      .wen  (wr_en),
      .waddr(wr_set),
      .wdata(wr_entries)
  );

endmodule
