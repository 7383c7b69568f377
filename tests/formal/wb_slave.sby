# pcalc_wb_slave proofs against a classic Wishbone master that may drop CYC at any clock: one
# sby task per property.
[tasks]
ack_err_exclusive
one_response
response_needs_transfer
response_in_time
err_no_side_effect
no_response_after_cyc_low
cancelled_read_keeps_data
discard_is_start

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang --top pcalc_formal_wb_top pcalc_pkg.sv pcalc_ctrl_if.sv pcalc_pstore_host_if.sv pcalc_rf_host_if.sv pcalc_key_if.sv pcalc_wb_slave.sv pcalc_formal_wb_props.sv pcalc_formal_wb_top.sv
prep -top pcalc_formal_wb_top
ack_err_exclusive: chformal -assert -remove t:$check c:*.p_ack_err_exclusive %d
one_response: chformal -assert -remove t:$check c:*.p_one_response %d
response_needs_transfer: chformal -assert -remove t:$check c:*.p_response_needs_transfer %d
response_in_time: chformal -assert -remove t:$check c:*.p_response_in_time %d
err_no_side_effect: chformal -assert -remove t:$check c:*.p_err_no_side_effect %d
no_response_after_cyc_low: chformal -assert -remove t:$check c:*.p_no_response_after_cyc_low %d
cancelled_read_keeps_data: chformal -assert -remove t:$check c:*.p_cancelled_read_keeps_data %d
discard_is_start: chformal -assert -remove t:$check c:*.p_discard_is_start %d
select -assert-count 1 t:$check c:*.p_* %i

[files]
../../rtl/pcalc_pkg.sv
../../rtl/pcalc_ctrl_if.sv
../../rtl/pcalc_pstore_host_if.sv
../../rtl/pcalc_rf_host_if.sv
../../rtl/pcalc_key_if.sv
../../rtl/pcalc_wb_slave.sv
pcalc_formal_wb_props.sv
pcalc_formal_wb_top.sv
