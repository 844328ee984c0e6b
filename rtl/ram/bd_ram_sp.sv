module bd_ram_sp #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  localparam int FLOP_LIMIT = 4096;

  // macro choice
  typedef enum int {
    TILE_FLOPS,
    TILE_2048X39,
    TILE_256X256,
    TILE_256X34,
    TILE_256X32,
    TILE_128X64,
    TILE_64X256
  } tile_e;

  localparam tile_e TILE =
      (DEPTH * WIDTH <= FLOP_LIMIT) ? TILE_FLOPS :
      (DEPTH >= 2048) ? TILE_2048X39 :
      (DEPTH > 128 && WIDTH <= 32) ? TILE_256X32 :
      (DEPTH > 128 && WIDTH <= 34) ? TILE_256X34 :
      (DEPTH > 128) ? TILE_256X256 :
      (DEPTH > 64) ? TILE_128X64 : TILE_64X256;

  localparam int TILE_DEPTH =
      (TILE == TILE_2048X39) ? 2048 :
      (TILE == TILE_128X64) ? 128 :
      (TILE == TILE_64X256) ? 64 : 256;

  localparam int TILE_WIDTH =
      (TILE == TILE_2048X39) ? 39 :
      (TILE == TILE_256X34) ? 34 :
      (TILE == TILE_256X32) ? 32 :
      (TILE == TILE_128X64) ? 64 : 256;

  if (TILE == TILE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) mem[addr] <= wdata;
      if (en && !we) rdata <= mem[addr];
    end

  end else begin : g_tiles
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [PAD_W-1:0] wdata_pad;
    logic [PAD_W-1:0] row_rdata[ROWS];

    // address split
    if (ROWS > 1) begin : g_rows
      assign tile_addr = addr[TILE_ADDR_W-1:0];
      assign row = addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign tile_addr = TILE_ADDR_W'(addr);
      assign row = '0;
    end

    assign wdata_pad = PAD_W'(wdata);

    // the row of the last read picks the output, so it holds like a macro
    if (ROWS > 1) begin : g_row_select
      localparam int ROW_SLOTS = 1 << ROW_W;

      logic [ROW_W-1:0] read_row_q;
      logic [ROW_SLOTS-1:0][PAD_W-1:0] slot_rdata;

      always_ff @(posedge clk) begin
        if (en && !we) read_row_q <= row;
      end

      // rows padded to a power of two so that the select stays in range
      for (genvar r = 0; r < ROW_SLOTS; r++) begin : g_slot
        if (r < ROWS) begin : g_used
          assign slot_rdata[r] = row_rdata[r];
        end else begin : g_pad
          assign slot_rdata[r] = '0;
        end
      end

      assign rdata = slot_rdata[read_row_q][WIDTH-1:0];
    end else begin : g_row_fixed
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_ce;

      assign tile_ce = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (TILE == TILE_2048X39) begin : g_m
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(tile_ce),
              .we_in(we),
              .addr_in(tile_addr),
              .wd_in(wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (TILE == TILE_256X256) begin : g_m
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(tile_ce),
              .we_in(we),
              .addr_in(tile_addr),
              .wd_in(wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (TILE == TILE_256X34) begin : g_m
          fakeram7_256x34 u_macro (
              .clk(clk),
              .ce_in(tile_ce),
              .we_in(we),
              .addr_in(tile_addr),
              .wd_in(wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (TILE == TILE_256X32) begin : g_m
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(tile_ce),
              .we_in(we),
              .addr_in(tile_addr),
              .wd_in(wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (TILE == TILE_128X64) begin : g_m
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(tile_ce),
              .we_in(we),
              .addr_in(tile_addr),
              .wd_in(wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_m
          fakeram7_64x256 u_macro (
              .clk(clk),
              .ce_in(tile_ce),
              .we_in(we),
              .addr_in(tile_addr),
              .wd_in(wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end
  end

endmodule
