// Binds the scan tick, keypad and display checkers into every instance of those units
// (test builds only).
bind pcalc_scan_tick pcalc_scan_tick_checker #(
    .SCAN_DIV(SCAN_DIV)
) u_scan_tick_checker (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .tick (tick_out.tick)
);

bind pcalc_keypad pcalc_keypad_checker u_keypad_checker (
    .clk_i            (clk_i),
    .rst_i            (rst_i),
    .tick             (tick_in.tick),
    .kp_row_o         (kp_row_o),
    .col_sync         (u_col_sync.q_o),
    .key_valid_o      (key_valid_o),
    .key_code_o       (key_code_o),
    .key_avail        (key.avail),
    .key_code         (key.code),
    .key_overrun      (key.overrun),
    .key_take         (key.take),
    .key_overrun_clear(key.overrun_clear),
    .key_discard      (key.discard)
);

bind pcalc_display pcalc_display_checker u_display_checker (
    .clk_i     (clk_i),
    .rst_i     (rst_i),
    .tick      (tick_in.tick),
    .disp_we   (disp.we),
    .disp_codes(disp.codes),
    .disp_seg_o(disp_seg_o),
    .disp_com_o(disp_com_o)
);
