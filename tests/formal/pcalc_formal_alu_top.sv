// pcalc_formal_alu_top: formal harness of pcalc_alu at a chosen DIGITS. Every input is free,
// the operation code included, so codes outside the table are covered too; the props module
// holds the equivalence with the ripple-carry reference and the checker's invariants.
module pcalc_formal_alu_top
  import pcalc_pkg::*;
#(
    parameter int DIGITS = DIGITS_DEFAULT
) (
    input  logic [         3:0] op_code,
    input  logic [4*DIGITS-1:0] a_i,
    input  logic [4*DIGITS-1:0] b_i,
    input  logic [ DIGIT_W-1:0] x_i,
    input  logic [ DIGIT_W-1:0] digit_in_i,
    output logic [4*DIGITS+3:0] formatted_o
);

  alu_op_e                op_i;
  logic    [4*DIGITS-1:0] result;
  logic    [ DIGIT_W-1:0] x_out;
  logic    [ DIGIT_W-1:0] sign;
  logic                   carry;
  logic                   zero;
  logic                   negative;
  logic                   a_bad;
  logic                   b_bad;

  assign op_i = alu_op_e'(op_code);

  pcalc_alu #(
      .DIGITS(DIGITS)
  ) u_alu (
      .op_i       (op_i),
      .a_i        (a_i),
      .b_i        (b_i),
      .x_i        (x_i),
      .digit_in_i (digit_in_i),
      .result_o   (result),
      .x_o        (x_out),
      .sign_o     (sign),
      .formatted_o(formatted_o),
      .carry_o    (carry),
      .zero_o     (zero),
      .negative_o (negative),
      .a_bad_o    (a_bad),
      .b_bad_o    (b_bad)
  );

  pcalc_formal_alu_props #(
      .DIGITS(DIGITS)
  ) u_props (
      .op_i       (op_i),
      .a_i        (a_i),
      .b_i        (b_i),
      .x_i        (x_i),
      .digit_in_i (digit_in_i),
      .result_o   (result),
      .x_o        (x_out),
      .sign_o     (sign),
      .formatted_o(formatted_o),
      .carry_o    (carry),
      .zero_o     (zero),
      .negative_o (negative),
      .a_bad_o    (a_bad),
      .b_bad_o    (b_bad)
  );

endmodule
