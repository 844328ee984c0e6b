module bd_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic ren,
    input logic [ADDR_W-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input logic wen,
    input logic [ADDR_W-1:0] waddr,
    input logic [WIDTH-1:0] wdata
);

  localparam int FLOP_LIMIT = 4096;

  // register-file choice
  typedef enum int {
    TILE_FLOPS,
    TILE_32X46,
    TILE_64X64,
    TILE_128X64
  } tile_e;

  localparam tile_e TILE =
      (DEPTH * WIDTH <= FLOP_LIMIT) ? TILE_FLOPS :
      (DEPTH <= 32) ? TILE_32X46 :
      (DEPTH <= 64) ? TILE_64X64 : TILE_128X64;

  localparam int TILE_DEPTH = (TILE == TILE_32X46) ? 32 : (TILE == TILE_64X64) ? 64 : 128;
  localparam int TILE_WIDTH = (TILE == TILE_32X46) ? 46 : 64;

  if (TILE == TILE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wen) mem[waddr] <= wdata;
      if (ren) rdata <= mem[raddr];
    end

  end else begin : g_tiles
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [PAD_W-1:0] wdata_pad;
    logic [PAD_W-1:0] row_rdata[ROWS];

    // address split
    if (ROWS > 1) begin : g_rows
      assign tile_raddr = raddr[TILE_ADDR_W-1:0];
      assign tile_waddr = waddr[TILE_ADDR_W-1:0];
      assign read_row   = raddr[ADDR_W-1:TILE_ADDR_W];
      assign write_row  = waddr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign tile_raddr = TILE_ADDR_W'(raddr);
      assign tile_waddr = TILE_ADDR_W'(waddr);
      assign read_row   = '0;
      assign write_row  = '0;
    end

    assign wdata_pad = PAD_W'(wdata);

    if (ROWS > 1) begin : g_row_select
      localparam int ROW_SLOTS = 1 << ROW_W;

      logic [ROW_W-1:0] read_row_q;
      logic [ROW_SLOTS-1:0][PAD_W-1:0] slot_rdata;

      always_ff @(posedge clk) begin
        if (ren) read_row_q <= read_row;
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
      logic tile_ren;
      logic tile_wen;

      assign tile_ren = ren && (read_row == ROW_W'(r));
      assign tile_wen = wen && (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (TILE == TILE_32X46) begin : g_m
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .ren_in(tile_ren),
              .raddr_in(tile_raddr),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk(clk),
              .wen_in(tile_wen),
              .waddr_in(tile_waddr),
              .wdata_in(wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in({TILE_WIDTH{1'b1}})
          );
        end else if (TILE == TILE_64X64) begin : g_m
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .ren_in(tile_ren),
              .raddr_in(tile_raddr),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk(clk),
              .wen_in(tile_wen),
              .waddr_in(tile_waddr),
              .wdata_in(wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in({TILE_WIDTH{1'b1}})
          );
        end else begin : g_m
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .ren_in(tile_ren),
              .raddr_in(tile_raddr),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk(clk),
              .wen_in(tile_wen),
              .waddr_in(tile_waddr),
              .wdata_in(wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in({TILE_WIDTH{1'b1}})
          );
        end
      end
    end
  end

endmodule
