# pcalc_alu equivalence with the ripple-carry reference and the checker's invariants, at DIGITS
# 3 and 16: one task per property and width. The unit is combinational, so abc pdr decides
# each property in its first frame.
[tasks]
d3_eq_result: d3 eq_result
d3_eq_x: d3 eq_x
d3_eq_sign: d3 eq_sign
d3_eq_formatted: d3 eq_formatted
d3_eq_carry: d3 eq_carry
d3_eq_zero: d3 eq_zero
d3_eq_negative: d3 eq_negative
d3_eq_a_bad: d3 eq_a_bad
d3_eq_b_bad: d3 eq_b_bad
d3_chk_result_bcd: d3 chk_result_bcd
d3_chk_x_bcd: d3 chk_x_bcd
d3_chk_sign_legal: d3 chk_sign_legal
d3_chk_not_carry_and_negative: d3 chk_not_carry_and_negative
d3_chk_formatted: d3 chk_formatted
d3_chk_zero: d3 chk_zero
d3_chk_a_bad: d3 chk_a_bad
d3_chk_b_bad: d3 chk_b_bad
d16_eq_result: d16 eq_result
d16_eq_x: d16 eq_x
d16_eq_sign: d16 eq_sign
d16_eq_formatted: d16 eq_formatted
d16_eq_carry: d16 eq_carry
d16_eq_zero: d16 eq_zero
d16_eq_negative: d16 eq_negative
d16_eq_a_bad: d16 eq_a_bad
d16_eq_b_bad: d16 eq_b_bad
d16_chk_result_bcd: d16 chk_result_bcd
d16_chk_x_bcd: d16 chk_x_bcd
d16_chk_sign_legal: d16 chk_sign_legal
d16_chk_not_carry_and_negative: d16 chk_not_carry_and_negative
d16_chk_formatted: d16 chk_formatted
d16_chk_zero: d16 chk_zero
d16_chk_a_bad: d16 chk_a_bad
d16_chk_b_bad: d16 chk_b_bad

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
d3: read_slang --top pcalc_formal_alu_top -G DIGITS=3 pcalc_pkg.sv pcalc_alu_digit.sv pcalc_alu_prefix.sv pcalc_alu.sv pcalc_alu_ripple_ref.sv pcalc_formal_alu_props.sv pcalc_formal_alu_top.sv
d16: read_slang --top pcalc_formal_alu_top -G DIGITS=16 pcalc_pkg.sv pcalc_alu_digit.sv pcalc_alu_prefix.sv pcalc_alu.sv pcalc_alu_ripple_ref.sv pcalc_formal_alu_props.sv pcalc_formal_alu_top.sv
prep -top pcalc_formal_alu_top
eq_result: chformal -assert -remove t:$check c:*.p_eq_result %d
eq_x: chformal -assert -remove t:$check c:*.p_eq_x %d
eq_sign: chformal -assert -remove t:$check c:*.p_eq_sign %d
eq_formatted: chformal -assert -remove t:$check c:*.p_eq_formatted %d
eq_carry: chformal -assert -remove t:$check c:*.p_eq_carry %d
eq_zero: chformal -assert -remove t:$check c:*.p_eq_zero %d
eq_negative: chformal -assert -remove t:$check c:*.p_eq_negative %d
eq_a_bad: chformal -assert -remove t:$check c:*.p_eq_a_bad %d
eq_b_bad: chformal -assert -remove t:$check c:*.p_eq_b_bad %d
chk_result_bcd: chformal -assert -remove t:$check c:*.p_chk_result_bcd %d
chk_x_bcd: chformal -assert -remove t:$check c:*.p_chk_x_bcd %d
chk_sign_legal: chformal -assert -remove t:$check c:*.p_chk_sign_legal %d
chk_not_carry_and_negative: chformal -assert -remove t:$check c:*.p_chk_not_carry_and_negative %d
chk_formatted: chformal -assert -remove t:$check c:*.p_chk_formatted %d
chk_zero: chformal -assert -remove t:$check c:*.p_chk_zero %d
chk_a_bad: chformal -assert -remove t:$check c:*.p_chk_a_bad %d
chk_b_bad: chformal -assert -remove t:$check c:*.p_chk_b_bad %d
select -assert-count 1 t:$check c:*.p_* %i

[files]
../../rtl/pcalc_pkg.sv
../../rtl/pcalc_alu_digit.sv
../../rtl/pcalc_alu_prefix.sv
../../rtl/pcalc_alu.sv
../checkers/pcalc_alu_ripple_ref.sv
pcalc_formal_alu_props.sv
pcalc_formal_alu_top.sv
