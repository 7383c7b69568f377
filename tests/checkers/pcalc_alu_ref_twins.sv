// pcalc_alu_ref_twins: the arithmetic unit proof's properties (tests/formal/alu.sby) as
// concurrent assertions, sampled on the execute stage's clock, where the unit's operands come
// from the X-stage flops; the reference is the proof's own ripple-carry module.
module pcalc_alu_ref_twins
  import pcalc_pkg::*;
#(
    parameter int DIGITS = DIGITS_DEFAULT
) (
    input logic                         clk_i,
    input logic                         rst_i,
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
  logic                      result_bcd;
  logic                      a_is_bcd;
  logic                      b_is_bcd;
  logic                      sign_legal;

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

  always_comb begin
    result_bcd = 1'b1;
    a_is_bcd   = 1'b1;
    b_is_bcd   = 1'b1;
    for (int digit = 0; digit < DIGITS; digit++) begin
      result_bcd = result_bcd && (result_o[DIGIT_W*digit+:DIGIT_W] <= DIGIT_MAX);
      a_is_bcd   = a_is_bcd && (a_i[DIGIT_W*digit+:DIGIT_W] <= DIGIT_MAX);
      b_is_bcd   = b_is_bcd && (b_i[DIGIT_W*digit+:DIGIT_W] <= DIGIT_MAX);
    end
  end

  // The proof's guard: results are specified for BCD inputs, the bad flags for every input.
  assign inputs_bcd = !ref_a_bad && !ref_b_bad && (x_i <= DIGIT_MAX) && (digit_in_i <= DIGIT_MAX);
  assign sign_legal = (sign_o == SIGN_POSITIVE) || (sign_o == SIGN_CARRY) ||
      (sign_o == SIGN_NEGATIVE);

  // Equivalence with the reference (alu.eq_*).
  a_eq_result :
  assert property (@(posedge clk_i) disable iff (rst_i) inputs_bcd |-> result_o == ref_result);
  a_eq_x :
  assert property (@(posedge clk_i) disable iff (rst_i) inputs_bcd |-> x_o == ref_x);
  a_eq_sign :
  assert property (@(posedge clk_i) disable iff (rst_i) inputs_bcd |-> sign_o == ref_sign);
  a_eq_formatted :
  assert property (@(posedge clk_i) disable iff (rst_i)
      inputs_bcd |-> formatted_o == {ref_sign, ref_result});
  a_eq_carry :
  assert property (@(posedge clk_i) disable iff (rst_i) inputs_bcd |-> carry_o == ref_carry);
  a_eq_zero :
  assert property (@(posedge clk_i) disable iff (rst_i) inputs_bcd |-> zero_o == ref_zero);
  a_eq_negative :
  assert property (@(posedge clk_i) disable iff (rst_i) inputs_bcd |-> negative_o == ref_negative);
  a_eq_a_bad :
  assert property (@(posedge clk_i) disable iff (rst_i) a_bad_o == ref_a_bad);
  a_eq_b_bad :
  assert property (@(posedge clk_i) disable iff (rst_i) b_bad_o == ref_b_bad);

  // The bound checker's invariants (alu.chk_*).
  a_chk_result_bcd :
  assert property (@(posedge clk_i) disable iff (rst_i) inputs_bcd |-> result_bcd);
  a_chk_x_bcd :
  assert property (@(posedge clk_i) disable iff (rst_i) inputs_bcd |-> x_o <= DIGIT_MAX);
  a_chk_sign_legal :
  assert property (@(posedge clk_i) disable iff (rst_i) sign_legal);
  a_chk_not_carry_and_negative :
  assert property (@(posedge clk_i) disable iff (rst_i) !(carry_o && negative_o));
  a_chk_formatted :
  assert property (@(posedge clk_i) disable iff (rst_i) formatted_o == {sign_o, result_o});
  a_chk_zero :
  assert property (@(posedge clk_i) disable iff (rst_i) inputs_bcd |-> zero_o == (result_o == '0));
  a_chk_a_bad :
  assert property (@(posedge clk_i) disable iff (rst_i) a_bad_o == !a_is_bcd);
  a_chk_b_bad :
  assert property (@(posedge clk_i) disable iff (rst_i) b_bad_o == !b_is_bcd);

endmodule
