// Binds the ripple-carry reference checker into every pcalc_alu (test builds only).
bind pcalc_alu pcalc_alu_ref_checker #(
    .DIGITS(DIGITS)
) u_alu_ref_checker (
    .op_i       (op_i),
    .a_i        (a_i),
    .b_i        (b_i),
    .x_i        (x_i),
    .digit_in_i (digit_in_i),
    .result_o   (result_o),
    .x_o        (x_o),
    .sign_o     (sign_o),
    .formatted_o(formatted_o),
    .carry_o    (carry_o),
    .zero_o     (zero_o),
    .negative_o (negative_o),
    .a_bad_o    (a_bad_o),
    .b_bad_o    (b_bad_o)
);
