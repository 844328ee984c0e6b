// cover points of the write-back buffer
module bd_cover_wbb
  import bd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_WBB-1:0] free_vec,
    input logic rd_rsp_valid,
    input logic rd_hit
);

  c_wbb_full :
  cover property (@(posedge clk) disable iff (!rst_n) free_vec == '0);
  c_wbb_read_hit :
  cover property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid && rd_hit);
  c_wbb_read_miss :
  cover property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid && !rd_hit);

endmodule

bind bd_wbb bd_cover_wbb u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .free_vec(free_vec),
    .rd_rsp_valid(rd.rsp_valid),
    .rd_hit(rd.hit)
);
