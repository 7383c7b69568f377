# pundit_drum RTL file list, in compile order.
rtl/drum/pdrum_pkg.sv
rtl/common/pcom_reg_if.sv
rtl/drum/pdrum_sensor_if.sv
rtl/drum/pdrum_cfg_if.sv
rtl/drum/pdrum_track_if.sv
rtl/drum/pdrum_seq_if.sv
rtl/drum/pdrum_bank_if.sv
rtl/drum/pdrum_line_if.sv
rtl/pcalc_sync2.sv
rtl/common/pcom_glitch_filter.sv
rtl/common/pcom_wb_front.sv
rtl/drum/pdrum_regs.sv
rtl/drum/pdrum_lbuf.sv
rtl/drum/pdrum_sensor.sv
rtl/drum/pdrum_track.sv
rtl/drum/pdrum_pulse_timer.sv
rtl/drum/pdrum_sched.sv
rtl/drum/pdrum_seq.sv
rtl/drum/pundit_drum.sv
