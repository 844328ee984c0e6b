module ram_sp_case #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int OPS   = 4000
) (
    input  logic clk,
    output logic done
);

  import bd_unit_pkg::*;

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int POOL = 48;

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[int];
  logic [ADDR_W-1:0] pool[POOL];
  logic [WIDTH-1:0] expect_data;
  logic have_expect;
  int mismatches;

  bd_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    for (int b = 0; b < WIDTH; b += 32) value = WIDTH'({value, $urandom()});
    return value;
  endfunction

  initial begin
    done = 1'b0;
    mismatches = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    have_expect = 1'b0;

    // ends, tile edges and random addresses
    pool[0] = '0;
    pool[1] = ADDR_W'(DEPTH - 1);
    pool[2] = ADDR_W'(DEPTH / 2 - 1);
    pool[3] = ADDR_W'(DEPTH / 2);
    pool[4] = ADDR_W'(255);
    pool[5] = ADDR_W'(256 % DEPTH);
    for (int p = 6; p < POOL; p++) pool[p] = ADDR_W'($urandom_range(DEPTH - 1));

    for (int n = 0; n < OPS; n++) begin
      @(negedge clk);
      if (have_expect && rdata !== expect_data) begin
        mismatches++;
        if (mismatches <= 5)
          fail($sformatf("sp %0dx%0d op %0d read %h, model %h", DEPTH, WIDTH, n, rdata,
                         expect_data));
        else count_error();
      end

      en = ($urandom_range(3) != 0);
      we = ($urandom_range(1) == 0) || (n < POOL);
      addr = (n < POOL) ? pool[n] : pool[$urandom_range(POOL-1)];
      wdata = random_data();

      if (en && we) model[int'(addr)] = wdata;
      if (en && !we) begin
        have_expect = model.exists(int'(addr));
        if (have_expect) expect_data = model[int'(addr)];
      end
    end

    @(negedge clk);
    en   = 1'b0;
    done = 1'b1;
  end

endmodule
