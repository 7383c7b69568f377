// Binds the pundit_norm checkers (test builds only) to the block's flat ports, with the
// block's own parameters.
bind pundit_norm pnorm_handshake_checker #(
    .OUT_DIGITS(OUT_DIGITS),
    .EXP_W     (EXP_W),
    .TAG_W     (TAG_W)
) u_handshake_checker (
    .clk_i      (clk_i),
    .rst_i      (rst_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_sign_o (out_sign_o),
    .out_coef_o (out_coef_o),
    .out_exp_o  (out_exp_o),
    .out_point_o(out_point_o),
    .out_tag_o  (out_tag_o),
    .out_flags_o(out_flags_o)
);

bind pundit_norm pnorm_result_checker #(
    .OUT_DIGITS(OUT_DIGITS),
    .EXP_W     (EXP_W),
    .EMIN      (EMIN),
    .EMAX      (EMAX)
) u_result_checker (
    .clk_i      (clk_i),
    .rst_i      (rst_i),
    .out_valid_o(out_valid_o),
    .out_sign_o (out_sign_o),
    .out_coef_o (out_coef_o),
    .out_exp_o  (out_exp_o),
    .out_point_o(out_point_o),
    .out_flags_o(out_flags_o)
);

bind pundit_norm pnorm_order_checker #(
    .OUT_DIGITS(OUT_DIGITS),
    .EXP_W     (EXP_W),
    .TAG_W     (TAG_W)
) u_order_checker (
    .clk_i      (clk_i),
    .rst_i      (rst_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_format_i(in_format_i),
    .in_prec_i  (in_prec_i),
    .in_tag_i   (in_tag_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_coef_o (out_coef_o),
    .out_exp_o  (out_exp_o),
    .out_point_o(out_point_o),
    .out_tag_o  (out_tag_o),
    .out_flags_o(out_flags_o)
);
