# pcalc_exec and pcalc_regfile proofs against a shadow register file, with the real ALU, at
# DIGITS 3 (the documents' width), 4 and 12 (the default, the first with a high host half).
[tasks]
fwd_rd_d3: d3 fwd_rd
fwd_rs_d3: d3 fwd_rs
rs_digits_d3: d3 rs_digits
rd_bcd_check_d3: d3 rd_bcd_check
rs_bcd_check_d3: d3 rs_bcd_check
host_refused_d3: d3 host_refused
host_accepted_d3: d3 host_accepted
fwd_rd_d4: d4 fwd_rd
fwd_rs_d4: d4 fwd_rs
rs_digits_d4: d4 rs_digits
rd_bcd_check_d4: d4 rd_bcd_check
rs_bcd_check_d4: d4 rs_bcd_check
host_refused_d4: d4 host_refused
host_accepted_d4: d4 host_accepted
fwd_rd_d12: d12 fwd_rd
fwd_rs_d12: d12 fwd_rs
rs_digits_d12: d12 rs_digits
rd_bcd_check_d12: d12 rd_bcd_check
rs_bcd_check_d12: d12 rs_bcd_check
host_refused_d12: d12 host_refused
host_accepted_d12: d12 host_accepted

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
d3: read_slang --top pcalc_formal_exec_top -G DIGITS=3 pcalc_pkg.sv pcalc_issue_if.sv pcalc_rf_if.sv pcalc_rf_host_if.sv pcalc_key_if.sv pcalc_disp_if.sv pcalc_alu_prefix.sv pcalc_alu_digit.sv pcalc_alu.sv pcalc_exec.sv pcalc_regfile.sv pcalc_exec_shadow.sv pcalc_formal_exec_props.sv pcalc_formal_exec_top.sv
d4: read_slang --top pcalc_formal_exec_top -G DIGITS=4 pcalc_pkg.sv pcalc_issue_if.sv pcalc_rf_if.sv pcalc_rf_host_if.sv pcalc_key_if.sv pcalc_disp_if.sv pcalc_alu_prefix.sv pcalc_alu_digit.sv pcalc_alu.sv pcalc_exec.sv pcalc_regfile.sv pcalc_exec_shadow.sv pcalc_formal_exec_props.sv pcalc_formal_exec_top.sv
d12: read_slang --top pcalc_formal_exec_top -G DIGITS=12 pcalc_pkg.sv pcalc_issue_if.sv pcalc_rf_if.sv pcalc_rf_host_if.sv pcalc_key_if.sv pcalc_disp_if.sv pcalc_alu_prefix.sv pcalc_alu_digit.sv pcalc_alu.sv pcalc_exec.sv pcalc_regfile.sv pcalc_exec_shadow.sv pcalc_formal_exec_props.sv pcalc_formal_exec_top.sv
prep -top pcalc_formal_exec_top
fwd_rd: chformal -assert -remove t:$check c:*.p_fwd_rd %d
fwd_rs: chformal -assert -remove t:$check c:*.p_fwd_rs %d
rs_digits: chformal -assert -remove t:$check c:*.p_rs_digits %d
rd_bcd_check: chformal -assert -remove t:$check c:*.p_rd_bcd_check %d
rs_bcd_check: chformal -assert -remove t:$check c:*.p_rs_bcd_check %d
host_refused: chformal -assert -remove t:$check c:*.p_host_refused %d
host_accepted: chformal -assert -remove t:$check c:*.p_host_accepted %d
select -assert-count 1 t:$check c:*.p_* %i

[files]
../../rtl/pcalc_pkg.sv
../../rtl/pcalc_issue_if.sv
../../rtl/pcalc_rf_if.sv
../../rtl/pcalc_rf_host_if.sv
../../rtl/pcalc_key_if.sv
../../rtl/pcalc_disp_if.sv
../../rtl/pcalc_alu_prefix.sv
../../rtl/pcalc_alu_digit.sv
../../rtl/pcalc_alu.sv
../../rtl/pcalc_exec.sv
../../rtl/pcalc_regfile.sv
../checkers/pcalc_exec_shadow.sv
pcalc_formal_exec_props.sv
pcalc_formal_exec_top.sv
