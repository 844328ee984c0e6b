bind bd_err_log bd_err_log_chk #(
    .NUM_ERR_SRC(NUM_ERR_SRC),
    .LOG_DEPTH(LOG_DEPTH),
    .CNT_W(CNT_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .err_valid(err_valid),
    .err_rec(err_rec),
    .pick(pick),
    .push(push),
    .do_pop(do_pop),
    .full(full),
    .head_valid(head_valid),
    .level(level),
    .overflow_count(overflow_count),
    .overflow_clear(overflow_clear),
    .class_count(class_count),
    .class_clear(class_clear),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .irq(irq)
);

bind bd_regs bd_regs_chk u_chk (
    .clk(clk),
    .apb_rst_n(apb_rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .inject_pulse_q(inject_pulse_q)
);

bind bd_reset_ctl bd_reset_ctl_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .por_n(por_n),
    .rst_n_q(rst_n_q),
    .epoch(epoch),
    .sweep_valid(init.sweep_valid),
    .fabric_open(init.fabric_open),
    .ports_open(init.ports_open),
    .tx_valid(rsp_out.valid),
    .tx_ready(rsp_out.ready),
    .tx_hdr(rsp_out.hdr),
    .ack_current(ack_current),
    .err_valid(err.valid)
);
