# pundit_vfd RTL file list, in compile order.
rtl/vfd/pvfd_pkg.sv
rtl/common/pcom_reg_if.sv
rtl/vfd/pvfd_cfg_if.sv
rtl/vfd/pvfd_bank_if.sv
rtl/vfd/pvfd_front_if.sv
rtl/vfd/pvfd_scan_if.sv
rtl/vfd/pvfd_fil_if.sv
rtl/common/pcom_wb_front.sv
rtl/vfd/pvfd_regs.sv
rtl/vfd/pvfd_dmem.sv
rtl/vfd/pvfd_scan.sv
rtl/vfd/pvfd_decode.sv
rtl/vfd/pvfd_anode.sv
rtl/vfd/pvfd_fil.sv
rtl/vfd/pundit_vfd.sv
