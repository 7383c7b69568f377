// Binds the concurrent twins of the arithmetic unit proof into the execute stage, on its clock
// and its ALU instance's ports (test builds only).
bind pcalc_exec pcalc_alu_ref_twins #(
    .DIGITS(DIGITS)
) u_alu_ref_twins (
    .clk_i      (clk_i),
    .rst_i      (rst_i),
    .op_i       (u_alu.op_i),
    .a_i        (u_alu.a_i),
    .b_i        (u_alu.b_i),
    .x_i        (u_alu.x_i),
    .digit_in_i (u_alu.digit_in_i),
    .result_o   (u_alu.result_o),
    .x_o        (u_alu.x_o),
    .sign_o     (u_alu.sign_o),
    .formatted_o(u_alu.formatted_o),
    .carry_o    (u_alu.carry_o),
    .zero_o     (u_alu.zero_o),
    .negative_o (u_alu.negative_o),
    .a_bad_o    (u_alu.a_bad_o),
    .b_bad_o    (u_alu.b_bad_o)
);
