# pundit_kam RTL file list, in compile order.
rtl/kam/pkam_pkg.sv
rtl/common/pcom_reg_if.sv
rtl/kam/pkam_store_if.sv
rtl/kam/pkam_enc_if.sv
rtl/kam/pkam_dec_if.sv
rtl/kam/pkam_host_if.sv
rtl/kam/pkam_scrub_if.sv
rtl/kam/pkam_pf_if.sv
rtl/pcalc_sync2.sv
rtl/common/pcom_wb_front.sv
rtl/kam/pkam_store.sv
rtl/kam/pkam_enc.sv
rtl/kam/pkam_dec.sv
rtl/kam/pkam_scrub.sv
rtl/kam/pkam_pfmon.sv
rtl/kam/pkam_ctrl.sv
rtl/kam/pkam_regs.sv
rtl/kam/pundit_kam.sv
