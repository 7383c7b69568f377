// pcalc_alu_checker: invariants of the combinational arithmetic unit, bound into every
// pcalc_alu. The unit has no clock, so the checks are deferred immediate assertions: they
// look at the settled values of a time step, not at intermediate combinational updates.
module pcalc_alu_checker
  import pcalc_pkg::alu_op_e;
  import pcalc_pkg::DIGITS_DEFAULT;
  import pcalc_pkg::DIGIT_W;
  import pcalc_pkg::SIGN_POSITIVE;
  import pcalc_pkg::SIGN_CARRY;
  import pcalc_pkg::SIGN_NEGATIVE;
#(
    parameter int DIGITS = DIGITS_DEFAULT
) (
    input alu_op_e                op_i,
    input logic    [4*DIGITS-1:0] a_i,
    input logic    [4*DIGITS-1:0] b_i,
    input logic    [ DIGIT_W-1:0] x_i,
    input logic    [ DIGIT_W-1:0] digit_in_i,
    input logic    [4*DIGITS-1:0] result_o,
    input logic    [ DIGIT_W-1:0] x_o,
    input logic    [ DIGIT_W-1:0] sign_o,
    input logic    [4*DIGITS+3:0] formatted_o,
    input logic                   carry_o,
    input logic                   zero_o,
    input logic                   negative_o,
    input logic                   a_bad_o,
    input logic                   b_bad_o
);

  localparam logic [DIGIT_W-1:0] DIGIT_MAX = 4'd9;

  function automatic logic word_is_bcd(input logic [4*DIGITS-1:0] word);
    logic is_bcd;
    is_bcd = 1'b1;
    for (int i = 0; i < DIGITS; i++) begin
      if (word[DIGIT_W*i+:DIGIT_W] > DIGIT_MAX) begin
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
  // The shifts move digit_in_i into the result, so it is an input digit like x_i.
  assign inputs_bcd = a_is_bcd && b_is_bcd && (x_i <= DIGIT_MAX) && (digit_in_i <= DIGIT_MAX);
  assign sign_legal = (sign_o == SIGN_POSITIVE) || (sign_o == SIGN_CARRY) ||
      (sign_o == SIGN_NEGATIVE);

  always_comb begin
    if (inputs_bcd) begin
      assert final (word_is_bcd(result_o))
      else $error("result %h is not BCD for op %s, a %h, b %h", result_o, op_i.name(), a_i, b_i);
      assert final (x_o <= DIGIT_MAX)
      else $error("x_o %h is not BCD for op %s, a %h, b %h, x %h", x_o, op_i.name(), a_i, b_i, x_i);
      // Z comes from the adder's digit signals, which mean nothing for a non-BCD operand;
      // such an operand faults in D and its flags never commit.
      assert final (zero_o == (result_o == '0))
      else $error("zero %b disagrees with result %h", zero_o, result_o);
    end
    assert final (sign_legal)
    else $error("sign %b is not 0000, 0001 or 1110 for op %s", sign_o, op_i.name());
    assert final (!(carry_o && negative_o))
    else $error("carry and negative both set for op %s, a %h, b %h", op_i.name(), a_i, b_i);
    assert final (formatted_o == {sign_o, result_o})
    else $error("formatted %h is not {sign, result}", formatted_o);
    assert final (a_bad_o == !a_is_bcd)
    else $error("a_bad %b disagrees with a %h", a_bad_o, a_i);
    assert final (b_bad_o == !b_is_bcd)
    else $error("b_bad %b disagrees with b %h", b_bad_o, b_i);
  end

endmodule
