module ram_1r1w_case #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int OPS   = 4000
) (
    input  logic clk,
    output logic done
);

  import bd_unit_pkg::*;

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int POOL = 40;

  logic ren;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] rdata;
  logic wen;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;

  logic [WIDTH-1:0] model[int];
  logic [ADDR_W-1:0] pool[POOL];
  logic [WIDTH-1:0] expect_data;
  logic have_expect;
  int mismatches;
  int collisions;

  bd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata)
  );

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    for (int b = 0; b < WIDTH; b += 32) value = WIDTH'({value, $urandom()});
    return value;
  endfunction

  initial begin
    done = 1'b0;
    mismatches = 0;
    collisions = 0;
    ren = 1'b0;
    wen = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    have_expect = 1'b0;

    pool[0] = '0;
    pool[1] = ADDR_W'(DEPTH - 1);
    pool[2] = ADDR_W'(DEPTH / 2 - 1);
    pool[3] = ADDR_W'(DEPTH / 2);
    for (int p = 4; p < POOL; p++) pool[p] = ADDR_W'($urandom_range(DEPTH - 1));

    for (int n = 0; n < OPS; n++) begin
      @(negedge clk);
      if (have_expect && rdata !== expect_data) begin
        mismatches++;
        if (mismatches <= 5)
          fail($sformatf("1r1w %0dx%0d op %0d read %h, model %h", DEPTH, WIDTH, n, rdata,
                         expect_data));
        else count_error();
      end

      wen   = ($urandom_range(2) != 0) || (n < POOL);
      waddr = (n < POOL) ? pool[n] : pool[$urandom_range(POOL-1)];
      wdata = random_data();
      ren   = (n >= POOL) && ($urandom_range(3) != 0);
      raddr = ($urandom_range(3) == 0) ? waddr : pool[$urandom_range(POOL-1)];

      // a read of the word written this cycle sees the old word
      if (ren) begin
        have_expect = model.exists(int'(raddr));
        if (have_expect) expect_data = model[int'(raddr)];
        if (wen && raddr == waddr && have_expect) collisions++;
      end
      if (wen) model[int'(waddr)] = wdata;
    end

    @(negedge clk);
    ren = 1'b0;
    wen = 1'b0;
    if (collisions == 0) begin
      fail($sformatf("1r1w %0dx%0d saw no read of a word being written", DEPTH, WIDTH));
    end
    done = 1'b1;
  end

endmodule
