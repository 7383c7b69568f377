# pundit_norm RTL file list, in compile order.
rtl/norm/pnorm_pkg.sv
rtl/norm/pnorm_op_if.sv
rtl/norm/pnorm_lz_if.sv
rtl/norm/pnorm_sh_if.sv
rtl/norm/pnorm_rnd_if.sv
