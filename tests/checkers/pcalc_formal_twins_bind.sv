// Binds the concurrent twins of the formal properties into pundit_calc (test builds only),
// on its flat ports, the fixed instance names and the units' internal names the proofs use.
bind pundit_calc pcalc_formal_twins #(
    .DIGITS  (DIGITS),
    .SCAN_DIV(SCAN_DIV)
) u_formal_twins (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .wb_adr_i(wb_adr_i),
    .wb_sel_i(wb_sel_i),
    .wb_cyc_i(wb_cyc_i),
    .wb_stb_i(wb_stb_i),
    .wb_we_i(wb_we_i),
    .wb_dat_i(wb_dat_i),
    .wb_ack_o(wb_ack_o),
    .wb_err_o(wb_err_o),
    .host_side_effect(pstore_host_bus.req || rf_host_bus.we || u_wb_slave.csr_write
        || ctrl_bus.start || ctrl_bus.step || ctrl_bus.cont || ctrl_bus.stop
        || (ctrl_bus.cause_clear != '0) || key_bus.overrun_clear),
    .running(ctrl_bus.running),
    .issue(issue_bus.issue),
    .d_fault(u_useq.d_fault),
    .cause(ctrl_bus.cause),
    .d_valid(issue_bus.d_valid),
    .instr_fields(fetch_bus.instr[pcalc_pkg::INSTR_W-1:pcalc_pkg::RSVD_LSB]),
    .instr_digit_imm(fetch_bus.instr[pcalc_pkg::DIGIT_W-1:0]),
    .d_rd_bad(issue_bus.d_rd_bad),
    .d_rs_bad(issue_bus.d_rs_bad),
    .rd_idx_a(rf_bus.rd_idx_a),
    .rd_data_a(rf_bus.rd_data_a),
    .rd_idx_b(rf_bus.rd_idx_b),
    .rd_data_b(rf_bus.rd_data_b),
    .we_a(rf_bus.we_a),
    .wr_idx_a(rf_bus.wr_idx_a),
    .we_b(rf_bus.we_b),
    .wr_idx_b(rf_bus.wr_idx_b),
    .stack_count(u_useq.stack_count),
    .kp_row_o(kp_row_o),
    .debounce(u_keypad.debounce_q),
    .key_valid_o(key_valid_o),
    .disp_com_o(disp_com_o),
    .tick(tick_bus.tick),
    .div_count(u_scan_tick.div_count_q)
);
