# pcalc_keypad proofs with a free tick, columns, take, discard and clear: one task per property.
[tasks]
rows_one_cold
debounce_range
key_valid_one_clock
avail_falls_only_at_drop
drop_keeps_only_new_key
no_overrun_at_drop

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang --top pcalc_formal_keypad_top pcalc_pkg.sv pcalc_tick_if.sv pcalc_key_if.sv pcalc_sync2.sv pcalc_keypad.sv pcalc_formal_keypad_props.sv pcalc_formal_keypad_top.sv
prep -top pcalc_formal_keypad_top
rows_one_cold: chformal -assert -remove t:$check c:*.p_rows_one_cold %d
debounce_range: chformal -assert -remove t:$check c:*.p_debounce_range %d
key_valid_one_clock: chformal -assert -remove t:$check c:*.p_key_valid_one_clock %d
avail_falls_only_at_drop: chformal -assert -remove t:$check c:*.p_avail_falls_only_at_drop %d
drop_keeps_only_new_key: chformal -assert -remove t:$check c:*.p_drop_keeps_only_new_key %d
no_overrun_at_drop: chformal -assert -remove t:$check c:*.p_no_overrun_at_drop %d
select -assert-count 1 t:$check c:*.p_* %i

[files]
../../rtl/pcalc_pkg.sv
../../rtl/pcalc_tick_if.sv
../../rtl/pcalc_key_if.sv
../../rtl/pcalc_sync2.sv
../../rtl/pcalc_keypad.sv
pcalc_formal_keypad_props.sv
pcalc_formal_keypad_top.sv
