// pcalc_formal_alu_props: proof obligations of pcalc_alu, one expression each: every output
// equals the ripple-carry reference for BCD inputs (the bad flags for any input), and the
// invariants of the bound checker hold, as that checker states them.
module pcalc_formal_alu_props
  import pcalc_pkg::*;
#(
    parameter int DIGITS = DIGITS_DEFAULT
) (
    input alu_op_e                      op_i,
    input logic    [DIGIT_W*DIGITS-1:0] a_i,
    input logic    [DIGIT_W*DIGITS-1:0] b_i,
    input logic    [       DIGIT_W-1:0] x_i,
    input logic    [       DIGIT_W-1:0] digit_in_i,
    input logic    [DIGIT_W*DIGITS-1:0] result_o,
    input logic    [       DIGIT_W-1:0] x_o,
    input logic    [       DIGIT_W-1:0] sign_o,
    input logic    [DIGIT_W*DIGITS+3:0] formatted_o,
    input logic                         carry_o,
    input logic                         zero_o,
    input logic                         negative_o,
    input logic                         a_bad_o,
    input logic                         b_bad_o
);

  localparam logic [DIGIT_W-1:0] DIGIT_MAX = 4'd9;

  logic [DIGIT_W*DIGITS-1:0] ref_result;
  logic [       DIGIT_W-1:0] ref_x;
  logic [       DIGIT_W-1:0] ref_sign;
  logic                      ref_carry;
  logic                      ref_zero;
  logic                      ref_negative;
  logic                      ref_a_bad;
  logic                      ref_b_bad;

  pcalc_alu_ripple_ref #(
      .DIGITS(DIGITS)
  ) u_ripple_ref (
      .op_i        (op_i),
      .a_i         (a_i),
      .b_i         (b_i),
      .x_i         (x_i),
      .digit_in_i  (digit_in_i),
      .ref_result  (ref_result),
      .ref_x       (ref_x),
      .ref_sign    (ref_sign),
      .ref_carry   (ref_carry),
      .ref_zero    (ref_zero),
      .ref_negative(ref_negative),
      .ref_a_bad   (ref_a_bad),
      .ref_b_bad   (ref_b_bad)
  );

  // The checker's BCD test, written again from its definition: every digit at most nine.
  function automatic logic word_is_bcd(input logic [DIGIT_W*DIGITS-1:0] word);
    logic is_bcd;
    is_bcd = 1'b1;
    for (int digit = 0; digit < DIGITS; digit++) begin
      if (word[DIGIT_W*digit+:DIGIT_W] > DIGIT_MAX) begin
        is_bcd = 1'b0;
      end
    end
    return is_bcd;
  endfunction

  logic a_is_bcd;
  logic b_is_bcd;
  logic inputs_bcd;
  logic sign_legal;

  assign a_is_bcd = word_is_bcd(a_i);
  assign b_is_bcd = word_is_bcd(b_i);
  // Results are specified for BCD inputs only. A guard, not an assumption, so the properties
  // that hold for any input are proved for any input.
  assign inputs_bcd = a_is_bcd && b_is_bcd && (x_i <= DIGIT_MAX) && (digit_in_i <= DIGIT_MAX);
  assign sign_legal = (sign_o == SIGN_POSITIVE) || (sign_o == SIGN_CARRY) ||
      (sign_o == SIGN_NEGATIVE);

  always_comb begin
    // Equivalence with the reference.
    p_eq_result : assert (!inputs_bcd || (result_o == ref_result));
    p_eq_x : assert (!inputs_bcd || (x_o == ref_x));
    p_eq_sign : assert (!inputs_bcd || (sign_o == ref_sign));
    p_eq_formatted : assert (!inputs_bcd || (formatted_o == {ref_sign, ref_result}));
    p_eq_carry : assert (!inputs_bcd || (carry_o == ref_carry));
    p_eq_zero : assert (!inputs_bcd || (zero_o == ref_zero));
    p_eq_negative : assert (!inputs_bcd || (negative_o == ref_negative));
    p_eq_a_bad : assert (a_bad_o == ref_a_bad);
    p_eq_b_bad : assert (b_bad_o == ref_b_bad);
    // The bound checker's invariants (pcalc_alu_checker), with its guards.
    p_chk_result_bcd : assert (!inputs_bcd || word_is_bcd(result_o));
    p_chk_x_bcd : assert (!inputs_bcd || (x_o <= DIGIT_MAX));
    p_chk_sign_legal : assert (sign_legal);
    p_chk_not_carry_and_negative : assert (!(carry_o && negative_o));
    p_chk_formatted : assert (formatted_o == {sign_o, result_o});
    p_chk_zero : assert (!inputs_bcd || (zero_o == (result_o == '0)));
    p_chk_a_bad : assert (a_bad_o == !a_is_bcd);
    p_chk_b_bad : assert (b_bad_o == !b_is_bcd);
  end

endmodule
