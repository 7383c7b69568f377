// Binds the host-side checkers into pundit_calc (test builds only), on its flat ports and
// the fixed interface and unit instance names.
bind pundit_calc pcalc_wb_checker u_wb_checker (
    .clk_i   (clk_i),
    .rst_i   (rst_i),
    .wb_adr_page(wb_adr_i[11:10]),
    .wb_cyc_i(wb_cyc_i),
    .wb_stb_i(wb_stb_i),
    .wb_we_i (wb_we_i),
    .wb_dat_o(wb_dat_o),
    .wb_ack_o(wb_ack_o),
    .wb_err_o(wb_err_o)
);

bind pundit_calc pcalc_useq_checker u_useq_checker (
    .clk_i      (clk_i),
    .rst_i      (rst_i),
    .running    (ctrl_bus.running),
    .issue      (issue_bus.issue),
    .x_valid    (u_useq.x_valid),
    .d_fault    (u_useq.d_fault),
    .stack_count(u_useq.stack_count),
    .rf_we_a    (rf_bus.we_a),
    .rf_we_b    (rf_bus.we_b)
);

bind pundit_calc pcalc_regfile_checker u_regfile_checker (
    .clk_i   (clk_i),
    .rst_i   (rst_i),
    .running (ctrl_bus.running),
    .host_we (rf_host_bus.we),
    .we_a    (rf_bus.we_a),
    .wr_idx_a(rf_bus.wr_idx_a),
    .we_b    (rf_bus.we_b),
    .wr_idx_b(rf_bus.wr_idx_b)
);
