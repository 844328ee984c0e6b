bind bd_data_array bd_data_array_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_write(req_write),
    .req_index(req_index),
    .rsp_valid(rsp_valid),
    .rsp_corrected_words(rsp_corrected_words),
    .rsp_uncorrected_words(rsp_uncorrected_words),
    .inject_armed_q(inject_armed_q),
    .inject_now(inject_now)
);
