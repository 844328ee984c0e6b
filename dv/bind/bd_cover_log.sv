// cover points of the error reports and the log
module bd_cover_log
  import bd_pkg::*;
#(
    parameter int NUM_ERR_SRC = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_ERR_SRC-1:0] err_valid,
    input err_rec_t [NUM_ERR_SRC-1:0] err_rec,
    input logic push,
    input err_rec_t pick_rec
);

  logic [NUM_ERR_CLASSES-1:0] logged;
  logic grant_no_entry;
  logic snoop_not_pending;
  logic stale_epoch;
  logic grantack_none;

  always_comb begin
    logged = '0;
    if (push) logged[syndrome_class(pick_rec.syndrome)] = 1'b1;
  end

  always_comb begin
    grant_no_entry = 1'b0;
    snoop_not_pending = 1'b0;
    stale_epoch = 1'b0;
    grantack_none = 1'b0;
    for (int s = 0; s < NUM_ERR_SRC; s++) begin
      if (err_valid[s]) begin
        if (err_rec[s].syndrome == SYN_NO_ENTRY && err_rec[s].msg_type inside {MSG_DATA, MSG_GRANTX})
          grant_no_entry = 1'b1;
        if (err_rec[s].syndrome == SYN_SNP_NOT_PENDING) snoop_not_pending = 1'b1;
        if (err_rec[s].syndrome == SYN_STALE_EPOCH) stale_epoch = 1'b1;
        if (err_rec[s].syndrome == SYN_GRANTACK_NONE) grantack_none = 1'b1;
      end
    end
  end

  // syndrome classes reaching the log
  c_log_integrity :
  cover property (@(posedge clk) disable iff (!rst_n) logged[ERRC_INTEGRITY]);
  c_log_format :
  cover property (@(posedge clk) disable iff (!rst_n) logged[ERRC_FORMAT]);
  c_log_stale :
  cover property (@(posedge clk) disable iff (!rst_n) logged[ERRC_STALE]);
  c_log_replay :
  cover property (@(posedge clk) disable iff (!rst_n) logged[ERRC_REPLAY]);
  c_log_protocol :
  cover property (@(posedge clk) disable iff (!rst_n) logged[ERRC_PROTOCOL]);
  c_log_core :
  cover property (@(posedge clk) disable iff (!rst_n) logged[ERRC_CORE]);
  c_log_ecc_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) logged[ERRC_ECC_CORR]);
  c_log_ecc_uncorrected :
  cover property (@(posedge clk) disable iff (!rst_n) logged[ERRC_ECC_UNCORR]);

  // single reports
  c_grant_no_entry :
  cover property (@(posedge clk) disable iff (!rst_n) grant_no_entry);
  c_snoop_not_pending :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_not_pending);
  c_stale_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) stale_epoch);
  c_grantack_none :
  cover property (@(posedge clk) disable iff (!rst_n) grantack_none);

endmodule

bind bd_err_log bd_cover_log #(
    .NUM_ERR_SRC(NUM_ERR_SRC)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .err_valid(err_valid),
    .err_rec(err_rec),
    .push(push),
    .pick_rec(pick_rec)
);
