module bd_tag_array
  import bd_pkg::*;
(
    input logic clk,
    input logic rd_en,
    input set_t rd_set,
    output tag_t [NUM_WAYS-1:0] rd_tags,
    input logic wr_en,
    input set_t wr_set,
    input tag_t [NUM_WAYS-1:0] wr_tags
);

  localparam int ROW_W = NUM_WAYS * TAG_W;

  logic en;
  logic [ROW_W-1:0] rdata;

  // one port, so a write takes the read slot of its cycle
  assign en = rd_en || wr_en;
  assign rd_tags = rdata;

  bd_ram_sp #(
      .DEPTH(NUM_SETS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk(clk),
      .en(en),
      .we(wr_en),
      .addr(wr_en ? wr_set : rd_set),
      .wdata(wr_tags),
      .rdata(rdata)
  );

endmodule
