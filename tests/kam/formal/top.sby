# pundit_kam proofs: the whole top, storage and data in full, with the Wishbone inputs, por_i,
# rst_i and pwr_fail_i free (classic master assumed, a reset in the first clock); one task per
# property and WORDS, 8 and 64. commit_whole is proved at WORDS 8 only: at 64 the solver blocks
# one state cube per entry and bit pair and does not finish within the time limit. The
# commit_whole and ready_clean_check tasks also prove the lemmas l_commit_* and l_check_* that
# their induction rests on.
[tasks]
no_write_locked_reset_w8
commit_whole_w8
clear_order_w8
scrub_yields_w8
ready_clean_check_w8
one_writer_w8
locked_sticky_w8
verdict_w8
tag_owner_w8
read_wait_w8
no_write_locked_reset_w64
clear_order_w64
scrub_yields_w64
ready_clean_check_w64
one_writer_w64
locked_sticky_w64
verdict_w64
tag_owner_w64
read_wait_w64
.*_w8 : w8
.*_w64 : w64
no_write_locked_reset_.* : no_write_locked_reset
commit_whole_.* : commit_whole
clear_order_.* : clear_order
scrub_yields_.* : scrub_yields
ready_clean_check_.* : ready_clean_check
one_writer_.* : one_writer
locked_sticky_.* : locked_sticky
verdict_.* : verdict
tag_owner_.* : tag_owner
read_wait_.* : read_wait

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
w8: read_slang --top pundit_kam -G WORDS=8 pkam_pkg.sv pcom_reg_if.sv pkam_store_if.sv pkam_enc_if.sv pkam_dec_if.sv pkam_host_if.sv pkam_scrub_if.sv pkam_pf_if.sv pcalc_sync2.sv pcom_wb_front.sv pkam_store.sv pkam_enc.sv pkam_dec.sv pkam_scrub.sv pkam_pfmon.sv pkam_ctrl.sv pkam_regs.sv pundit_kam.sv pkam_formal_twins_pkg.sv pkam_formal_props.sv
w64: read_slang --top pundit_kam -G WORDS=64 pkam_pkg.sv pcom_reg_if.sv pkam_store_if.sv pkam_enc_if.sv pkam_dec_if.sv pkam_host_if.sv pkam_scrub_if.sv pkam_pf_if.sv pcalc_sync2.sv pcom_wb_front.sv pkam_store.sv pkam_enc.sv pkam_dec.sv pkam_scrub.sv pkam_pfmon.sv pkam_ctrl.sv pkam_regs.sv pundit_kam.sv pkam_formal_twins_pkg.sv pkam_formal_props.sv
prep -top pundit_kam
no_write_locked_reset: chformal -assert -remove t:$check c:*.p_no_write_locked_reset %d
commit_whole: chformal -assert -remove t:$check c:*.p_commit_whole c:*.l_commit_* %u %d
clear_order: chformal -assert -remove t:$check c:*.p_clear_order %d
scrub_yields: chformal -assert -remove t:$check c:*.p_scrub_yields %d
ready_clean_check: chformal -assert -remove t:$check c:*.p_ready_clean_check c:*.l_check_* %u %d
one_writer: chformal -assert -remove t:$check c:*.p_one_writer %d
locked_sticky: chformal -assert -remove t:$check c:*.p_locked_sticky %d
verdict: chformal -assert -remove t:$check c:*.p_verdict %d
tag_owner: chformal -assert -remove t:$check c:*.p_tag_owner %d
read_wait: chformal -assert -remove t:$check c:*.p_read_wait %d
select -assert-count 1 t:$check c:*.p_* %i
commit_whole: select -assert-count 2 t:$check c:*.l_commit_* %i
ready_clean_check: select -assert-count 1 t:$check c:*.l_check_* %i

[files]
../../../rtl/kam/pkam_pkg.sv
../../../rtl/common/pcom_reg_if.sv
../../../rtl/kam/pkam_store_if.sv
../../../rtl/kam/pkam_enc_if.sv
../../../rtl/kam/pkam_dec_if.sv
../../../rtl/kam/pkam_host_if.sv
../../../rtl/kam/pkam_scrub_if.sv
../../../rtl/kam/pkam_pf_if.sv
../../../rtl/pcalc_sync2.sv
../../../rtl/common/pcom_wb_front.sv
../../../rtl/kam/pkam_store.sv
../../../rtl/kam/pkam_enc.sv
../../../rtl/kam/pkam_dec.sv
../../../rtl/kam/pkam_scrub.sv
../../../rtl/kam/pkam_pfmon.sv
../../../rtl/kam/pkam_ctrl.sv
../../../rtl/kam/pkam_regs.sv
../../../rtl/kam/pundit_kam.sv
../checkers/pkam_formal_twins_pkg.sv
pkam_formal_props.sv
