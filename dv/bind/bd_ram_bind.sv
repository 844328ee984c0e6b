bind bd_ram_sp bd_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);

bind bd_ram_1r1w bd_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk  (clk),
    .ren  (ren),
    .raddr(raddr),
    .wen  (wen),
    .waddr(waddr)
);
