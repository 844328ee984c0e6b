module tb;
  import bd_unit_pkg::*;

  localparam int CASES = 11;

  logic clk;
  logic [CASES-1:0] done;

  initial run_clock(clk);

  // flops
  ram_sp_case #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_sp_flops (
      .clk(clk),
      .done(done[0])
  );

  // two rows of 2048x39
  ram_sp_case #(
      .DEPTH(4096),
      .WIDTH(582)
  ) u_sp_2048x39 (
      .clk(clk),
      .done(done[1])
  );

  // four rows of 256x256
  ram_sp_case #(
      .DEPTH(1024),
      .WIDTH(300)
  ) u_sp_256x256 (
      .clk(clk),
      .done(done[2])
  );

  // 64x256 for a shallow wide buffer
  ram_sp_case #(
      .DEPTH(16),
      .WIDTH(577)
  ) u_sp_64x256 (
      .clk(clk),
      .done(done[3])
  );

  ram_1r1w_case #(
      .DEPTH(16),
      .WIDTH(40)
  ) u_1r1w_flops (
      .clk(clk),
      .done(done[4])
  );

  // two rows of 128x64
  ram_1r1w_case #(
      .DEPTH(256),
      .WIDTH(208)
  ) u_1r1w_128x64 (
      .clk(clk),
      .done(done[5])
  );

  ram_1r1w_case #(
      .DEPTH(64),
      .WIDTH(513)
  ) u_1r1w_64x64 (
      .clk(clk),
      .done(done[6])
  );

  // narrow and mid-depth tiles
  ram_sp_case #(
      .DEPTH(256),
      .WIDTH(30)
  ) u_sp_256x32 (
      .clk(clk),
      .done(done[7])
  );

  ram_sp_case #(
      .DEPTH(512),
      .WIDTH(34)
  ) u_sp_256x34 (
      .clk(clk),
      .done(done[8])
  );

  ram_sp_case #(
      .DEPTH(128),
      .WIDTH(100)
  ) u_sp_128x64 (
      .clk(clk),
      .done(done[9])
  );

  ram_1r1w_case #(
      .DEPTH(32),
      .WIDTH(200)
  ) u_1r1w_32x46 (
      .clk(clk),
      .done(done[10])
  );

  // every mismatch of every wrapper is counted
  initial begin
    error_limit = 0;
    wait (&done);
    finish("ram", $sformatf("%0d wrappers", CASES));
  end

endmodule
