// pcalc_alu_ref_checker: compares every pcalc_alu output with the ripple-carry reference, the
// same module the formal equivalence proof uses. The unit has no clock, so the comparisons are
// deferred immediate assertions on the settled values of each time step.
module pcalc_alu_ref_checker
  import pcalc_pkg::alu_op_e;
  import pcalc_pkg::DIGITS_DEFAULT;
  import pcalc_pkg::DIGIT_W;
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
  logic                      inputs_bcd;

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

  // Results are specified for BCD inputs only; the bad flags for every input.
  assign inputs_bcd = !ref_a_bad && !ref_b_bad && (x_i <= DIGIT_MAX) && (digit_in_i <= DIGIT_MAX);

  always_comb begin
    if (inputs_bcd) begin
      assert final (result_o == ref_result)
      else
        $error(
            "result %h, reference %h: op %s, a %h, b %h",
            result_o,
            ref_result,
            op_i.name(),
            a_i,
            b_i
        );
      assert final (x_o == ref_x)
      else
        $error(
            "x %h, reference %h: op %s, a %h, b %h, x %h", x_o, ref_x, op_i.name(), a_i, b_i, x_i
        );
      assert final (sign_o == ref_sign)
      else
        $error("sign %b, reference %b: op %s, a %h, b %h", sign_o, ref_sign, op_i.name(), a_i, b_i);
      assert final (formatted_o == {ref_sign, ref_result})
      else
        $error(
            "formatted %h, reference %h: op %s", formatted_o, {ref_sign, ref_result}, op_i.name()
        );
      assert final (carry_o == ref_carry)
      else
        $error(
            "carry %b, reference %b: op %s, a %h, b %h", carry_o, ref_carry, op_i.name(), a_i, b_i
        );
      assert final (zero_o == ref_zero)
      else
        $error("zero %b, reference %b: op %s, a %h, b %h", zero_o, ref_zero, op_i.name(), a_i, b_i);
      assert final (negative_o == ref_negative)
      else
        $error(
            "negative %b, reference %b: op %s, a %h, b %h",
            negative_o,
            ref_negative,
            op_i.name(),
            a_i,
            b_i
        );
    end
    assert final (a_bad_o == ref_a_bad)
    else $error("a_bad %b, reference %b: a %h", a_bad_o, ref_a_bad, a_i);
    assert final (b_bad_o == ref_b_bad)
    else $error("b_bad %b, reference %b: b %h", b_bad_o, ref_b_bad, b_i);
  end

endmodule
