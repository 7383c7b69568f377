# pundit_norm RTL file list, in compile order.
rtl/norm/pnorm_pkg.sv
rtl/norm/pnorm_op_if.sv
rtl/norm/pnorm_lz_if.sv
rtl/norm/pnorm_sh_if.sv
rtl/norm/pnorm_rnd_if.sv
rtl/norm/pnorm_lzc_if.sv
rtl/norm/pnorm_shift_if.sv
rtl/norm/pnorm_plan_if.sv
rtl/norm/pnorm_round_if.sv
rtl/norm/pnorm_incr_if.sv
rtl/norm/pnorm_renorm_if.sv
rtl/norm/pnorm_format_if.sv
rtl/norm/pnorm_range_if.sv
rtl/norm/pnorm_lzc.sv
rtl/norm/pnorm_shift.sv
rtl/norm/pnorm_plan.sv
rtl/norm/pnorm_round.sv
rtl/norm/pnorm_incr.sv
rtl/norm/pnorm_renorm.sv
rtl/norm/pnorm_format.sv
rtl/norm/pnorm_range.sv
rtl/norm/pnorm_input.sv
rtl/norm/pnorm_stage_a.sv
rtl/norm/pnorm_stage_b.sv
rtl/norm/pnorm_stage_c.sv
rtl/norm/pnorm_stage_d.sv
rtl/norm/pundit_norm.sv
