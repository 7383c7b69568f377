# pcalc_useq proofs with a free instruction word, operand checks and host commands: one task per property.
[tasks]
no_issue_halted
no_issue_on_fault
stack_count_max
fault_halts

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang --top pcalc_formal_useq_top pcalc_pkg.sv pcalc_ctrl_if.sv pcalc_fetch_if.sv pcalc_issue_if.sv pcalc_key_if.sv pcalc_useq.sv pcalc_formal_useq_props.sv pcalc_formal_useq_top.sv
prep -top pcalc_formal_useq_top
no_issue_halted: chformal -assert -remove t:$check c:*.p_no_issue_halted %d
no_issue_on_fault: chformal -assert -remove t:$check c:*.p_no_issue_on_fault %d
stack_count_max: chformal -assert -remove t:$check c:*.p_stack_count_max %d
fault_halts: chformal -assert -remove t:$check c:*.p_fault_halts %d
select -assert-count 1 t:$check c:*.p_* %i

[files]
../../rtl/pcalc_pkg.sv
../../rtl/pcalc_ctrl_if.sv
../../rtl/pcalc_fetch_if.sv
../../rtl/pcalc_issue_if.sv
../../rtl/pcalc_key_if.sv
../../rtl/pcalc_useq.sv
pcalc_formal_useq_props.sv
pcalc_formal_useq_top.sv
