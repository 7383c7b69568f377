# pcalc_display proof with a free tick and display writes.
[tasks]
com_one_cold

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang --top pcalc_formal_display_top pcalc_pkg.sv pcalc_tick_if.sv pcalc_disp_if.sv pcalc_display.sv pcalc_formal_display_props.sv pcalc_formal_display_top.sv
prep -top pcalc_formal_display_top
com_one_cold: chformal -assert -remove t:$check c:*.p_com_one_cold %d
select -assert-count 1 t:$check c:*.p_* %i

[files]
../../rtl/pcalc_pkg.sv
../../rtl/pcalc_tick_if.sv
../../rtl/pcalc_disp_if.sv
../../rtl/pcalc_display.sv
pcalc_formal_display_props.sv
pcalc_formal_display_top.sv
