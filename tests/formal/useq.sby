# pcalc_useq proofs with a free instruction word, operand checks and host commands: one task per
# property. The spec-table decode of the word comes from the checkers folder, shared with the twins.
[tasks]
no_issue_halted
no_issue_on_fault
stack_count_max
fault_halts
no_issue_undefined_op
no_issue_undefined_cnt
no_issue_undefined_next
no_issue_undefined_cond
no_issue_reserved_bits
no_issue_double_shift_same
no_issue_digit_imm_over_nine
no_issue_rd_not_bcd
no_issue_rs_not_bcd
undefined_halts_bad_opcode

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang --top pcalc_formal_useq_top pcalc_pkg.sv pcalc_ctrl_if.sv pcalc_fetch_if.sv pcalc_issue_if.sv pcalc_key_if.sv pcalc_useq.sv pcalc_spec_fault_decode.sv pcalc_formal_useq_props.sv pcalc_formal_useq_top.sv
prep -top pcalc_formal_useq_top
no_issue_halted: chformal -assert -remove t:$check c:*.p_no_issue_halted %d
no_issue_on_fault: chformal -assert -remove t:$check c:*.p_no_issue_on_fault %d
stack_count_max: chformal -assert -remove t:$check c:*.p_stack_count_max %d
fault_halts: chformal -assert -remove t:$check c:*.p_fault_halts %d
no_issue_undefined_op: chformal -assert -remove t:$check c:*.p_no_issue_undefined_op %d
no_issue_undefined_cnt: chformal -assert -remove t:$check c:*.p_no_issue_undefined_cnt %d
no_issue_undefined_next: chformal -assert -remove t:$check c:*.p_no_issue_undefined_next %d
no_issue_undefined_cond: chformal -assert -remove t:$check c:*.p_no_issue_undefined_cond %d
no_issue_reserved_bits: chformal -assert -remove t:$check c:*.p_no_issue_reserved_bits %d
no_issue_double_shift_same: chformal -assert -remove t:$check c:*.p_no_issue_double_shift_same %d
no_issue_digit_imm_over_nine: chformal -assert -remove t:$check c:*.p_no_issue_digit_imm_over_nine %d
no_issue_rd_not_bcd: chformal -assert -remove t:$check c:*.p_no_issue_rd_not_bcd %d
no_issue_rs_not_bcd: chformal -assert -remove t:$check c:*.p_no_issue_rs_not_bcd %d
undefined_halts_bad_opcode: chformal -assert -remove t:$check c:*.p_undefined_halts_bad_opcode %d
select -assert-count 1 t:$check c:*.p_* %i

[files]
../../rtl/pcalc_pkg.sv
../../rtl/pcalc_ctrl_if.sv
../../rtl/pcalc_fetch_if.sv
../../rtl/pcalc_issue_if.sv
../../rtl/pcalc_key_if.sv
../../rtl/pcalc_useq.sv
../checkers/pcalc_spec_fault_decode.sv
pcalc_formal_useq_props.sv
pcalc_formal_useq_top.sv
