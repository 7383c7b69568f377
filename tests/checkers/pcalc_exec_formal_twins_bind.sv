// Binds the concurrent twins of the execute-stage and register-file proofs into pundit_calc
// (test builds only), on its interface instances and the execute unit's rd_seen and rs_seen.
bind pundit_calc pcalc_exec_formal_twins #(
    .DIGITS(DIGITS)
) u_exec_formal_twins (
    .clk_i       (clk_i),
    .rst_i       (rst_i),
    .running     (ctrl_bus.running),
    .d_valid     (issue_bus.d_valid),
    .d_rd        (issue_bus.d_rd),
    .d_rs        (issue_bus.d_rs),
    .issue       (issue_bus.issue),
    .op          (issue_bus.op),
    .d_rd_bad    (issue_bus.d_rd_bad),
    .d_rs_bad    (issue_bus.d_rs_bad),
    .d_rs_digit0 (issue_bus.d_rs_digit0),
    .d_rs_digit1 (issue_bus.d_rs_digit1),
    .rd_seen     (u_exec.rd_seen),
    .rs_seen     (u_exec.rs_seen),
    .rd_idx_a    (rf_bus.rd_idx_a),
    .rd_data_a   (rf_bus.rd_data_a),
    .rd_idx_b    (rf_bus.rd_idx_b),
    .rd_data_b   (rf_bus.rd_data_b),
    .we_a        (rf_bus.we_a),
    .wr_idx_a    (rf_bus.wr_idx_a),
    .wr_data_a   (rf_bus.wr_data_a),
    .we_b        (rf_bus.we_b),
    .wr_idx_b    (rf_bus.wr_idx_b),
    .wr_data_b   (rf_bus.wr_data_b),
    .host_reg_idx(rf_host_bus.reg_idx),
    .host_half   (rf_host_bus.half),
    .host_we     (rf_host_bus.we),
    .host_byte_en(rf_host_bus.byte_en),
    .host_wdata  (rf_host_bus.wdata),
    .host_rdata  (rf_host_bus.rdata)
);
