# pundit_drum proofs: the whole top at COLUMNS 4 with tp_i, rp_i and the Wishbone inputs free
# (classic master assumed), reset free after the first clock; one task per property. The three
# timing tasks also prove the invariants h_* that their induction rests on, and done_once the
# invariants hb_* that its induction rests on.
[tasks]
busy_le_max_simul
on_time_max
on_time_exact
delay_exact
no_hammer_outside_print
outputs_off_after_stop
sync_cuts_hammers
no_done_on_sync
queue_kept
printing_kept
done_once
strike_once
no_queue_at_flush
events_exclusive

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang --top pundit_drum -G COLUMNS=4 pdrum_pkg.sv pcom_reg_if.sv pdrum_sensor_if.sv pdrum_cfg_if.sv pdrum_track_if.sv pdrum_seq_if.sv pdrum_bank_if.sv pdrum_line_if.sv pcalc_sync2.sv pcom_glitch_filter.sv pcom_wb_front.sv pdrum_regs.sv pdrum_lbuf.sv pdrum_sensor.sv pdrum_track.sv pdrum_pulse_timer.sv pdrum_sched.sv pdrum_seq.sv pundit_drum.sv pdrum_formal_twins_history.sv pdrum_formal_props.sv
prep -top pundit_drum
busy_le_max_simul: chformal -assert -remove t:$check c:*.p_busy_le_max_simul %d
on_time_max: chformal -assert -remove t:$check c:*.p_on_time_max c:*.h_* %u %d
on_time_exact: chformal -assert -remove t:$check c:*.p_on_time_exact c:*.h_* %u %d
delay_exact: chformal -assert -remove t:$check c:*.p_delay_exact c:*.h_* %u %d
no_hammer_outside_print: chformal -assert -remove t:$check c:*.p_no_hammer_outside_print %d
outputs_off_after_stop: chformal -assert -remove t:$check c:*.p_outputs_off_after_stop %d
sync_cuts_hammers: chformal -assert -remove t:$check c:*.p_sync_cuts_hammers %d
no_done_on_sync: chformal -assert -remove t:$check c:*.p_no_done_on_sync %d
queue_kept: chformal -assert -remove t:$check c:*.p_queue_kept %d
printing_kept: chformal -assert -remove t:$check c:*.p_printing_kept %d
done_once: chformal -assert -remove t:$check c:*.p_done_once c:*.hb_* %u %d
strike_once: chformal -assert -remove t:$check c:*.p_strike_once %d
no_queue_at_flush: chformal -assert -remove t:$check c:*.p_no_queue_at_flush %d
events_exclusive: chformal -assert -remove t:$check c:*.p_events_exclusive %d
select -assert-count 1 t:$check c:*.p_* %i
done_once: select -assert-count 2 t:$check c:*.hb_* %i

[files]
../../../rtl/drum/pdrum_pkg.sv
../../../rtl/common/pcom_reg_if.sv
../../../rtl/drum/pdrum_sensor_if.sv
../../../rtl/drum/pdrum_cfg_if.sv
../../../rtl/drum/pdrum_track_if.sv
../../../rtl/drum/pdrum_seq_if.sv
../../../rtl/drum/pdrum_bank_if.sv
../../../rtl/drum/pdrum_line_if.sv
../../../rtl/pcalc_sync2.sv
../../../rtl/common/pcom_glitch_filter.sv
../../../rtl/common/pcom_wb_front.sv
../../../rtl/drum/pdrum_regs.sv
../../../rtl/drum/pdrum_lbuf.sv
../../../rtl/drum/pdrum_sensor.sv
../../../rtl/drum/pdrum_track.sv
../../../rtl/drum/pdrum_pulse_timer.sv
../../../rtl/drum/pdrum_sched.sv
../../../rtl/drum/pdrum_seq.sv
../../../rtl/drum/pundit_drum.sv
../checkers/pdrum_formal_twins_history.sv
pdrum_formal_props.sv
