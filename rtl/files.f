# pundit-calc RTL file list, in compile order.
rtl/pcalc_pkg.sv
rtl/pcalc_ctrl_if.sv
rtl/pcalc_fetch_if.sv
rtl/pcalc_pstore_host_if.sv
rtl/pcalc_rf_host_if.sv
rtl/pcalc_rf_if.sv
rtl/pcalc_issue_if.sv
rtl/pcalc_key_if.sv
rtl/pcalc_disp_if.sv
rtl/pcalc_tick_if.sv
rtl/pcalc_alu_digit.sv
rtl/pcalc_alu_prefix.sv
rtl/pcalc_alu.sv
rtl/pcalc_regfile.sv
rtl/pcalc_exec.sv
rtl/pcalc_useq.sv
rtl/pcalc_ram_256x32.sv
rtl/pcalc_pstore.sv
rtl/pcalc_wb_slave.sv
rtl/pcalc_scan_tick.sv
rtl/pcalc_sync2.sv
rtl/pcalc_keypad.sv
rtl/pcalc_display.sv
rtl/pundit_calc.sv
