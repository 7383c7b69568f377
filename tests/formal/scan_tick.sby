# pcalc_scan_tick proofs at SCAN_DIV 16 (the minimum), 3686 (the default) and 1048575 (the maximum).
[tasks]
tick_not_consecutive_div16: div16 tick_not_consecutive
div_count_below_div16: div16 div_count_below
tick_not_consecutive_div3686: div3686 tick_not_consecutive
div_count_below_div3686: div3686 div_count_below
tick_not_consecutive_div1048575: div1048575 tick_not_consecutive
div_count_below_div1048575: div1048575 div_count_below

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
div16: read_slang --top pcalc_formal_scan_tick_top -G SCAN_DIV=16 pcalc_pkg.sv pcalc_tick_if.sv pcalc_scan_tick.sv pcalc_formal_scan_tick_props.sv pcalc_formal_scan_tick_top.sv
div3686: read_slang --top pcalc_formal_scan_tick_top -G SCAN_DIV=3686 pcalc_pkg.sv pcalc_tick_if.sv pcalc_scan_tick.sv pcalc_formal_scan_tick_props.sv pcalc_formal_scan_tick_top.sv
div1048575: read_slang --top pcalc_formal_scan_tick_top -G SCAN_DIV=1048575 pcalc_pkg.sv pcalc_tick_if.sv pcalc_scan_tick.sv pcalc_formal_scan_tick_props.sv pcalc_formal_scan_tick_top.sv
prep -top pcalc_formal_scan_tick_top
tick_not_consecutive: chformal -assert -remove t:$check c:*.p_tick_not_consecutive %d
div_count_below: chformal -assert -remove t:$check c:*.p_div_count_below %d
select -assert-count 1 t:$check c:*.p_* %i

[files]
../../rtl/pcalc_pkg.sv
../../rtl/pcalc_tick_if.sv
../../rtl/pcalc_scan_tick.sv
pcalc_formal_scan_tick_props.sv
pcalc_formal_scan_tick_top.sv
