// pnorm_result_checker: invariants of every presented pundit_norm result. The coefficient
// is BCD and normalized unless zero, the zero flag marks exactly the number zero, flagged
// results carry the chapter's fixed values, and overflow and underflow are exclusive.
module pnorm_result_checker #(
    parameter int OUT_DIGITS = pnorm_pkg::OUT_DIGITS_DEFAULT,
    parameter int EXP_W      = pnorm_pkg::EXP_W_DEFAULT,
    parameter int EMIN       = pnorm_pkg::EMIN_DEFAULT,
    parameter int EMAX       = pnorm_pkg::EMAX_DEFAULT
) (
    input logic                                     clk_i,
    input logic                                     rst_i,
    input logic                                     out_valid_o,
    input logic                                     out_sign_o,
    input logic [pnorm_pkg::DIGIT_W*OUT_DIGITS-1:0] out_coef_o,
    input logic [                        EXP_W-1:0] out_exp_o,
    input logic [           pnorm_pkg::POINT_W-1:0] out_point_o,
    input logic [            pnorm_pkg::FLAG_W-1:0] out_flags_o
);

  import pnorm_pkg::*;

  localparam int COEF_W = DIGIT_W * OUT_DIGITS;
  // The exponent ENG may show below EMIN: EMIN rounded down to a multiple of three.
  localparam int ENG_EXP_LOWEST = EMIN - (ENG_GROUP - 1);
  localparam logic [POINT_W-1:0] POINT_ONE = POINT_W'(1);

  logic                    bcd;
  logic                    coef_zero;
  logic                    leading_zero;
  logic                    all_nines;
  logic                    inexact;
  logic                    overflow;
  logic                    underflow;
  logic                    invalid;
  logic                    zero;
  logic                    fallback;
  logic                    zero_fields;
  logic signed [EXP_W-1:0] exp_shown;

  always_comb begin
    bcd       = 1'b1;
    all_nines = 1'b1;
    for (int i = 0; i < OUT_DIGITS; i++) begin
      bcd       = bcd & (out_coef_o[DIGIT_W*i+:DIGIT_W] <= DIGIT_BCD_MAX);
      all_nines = all_nines & (out_coef_o[DIGIT_W*i+:DIGIT_W] == DIGIT_NINE);
    end
  end

  assign coef_zero    = out_coef_o == '0;
  assign leading_zero = out_coef_o[COEF_W-1-:DIGIT_W] == DIGIT_ZERO;
  assign inexact      = out_flags_o[FLAG_INEXACT];
  assign overflow     = out_flags_o[FLAG_OVERFLOW];
  assign underflow    = out_flags_o[FLAG_UNDERFLOW];
  assign invalid      = out_flags_o[FLAG_INVALID];
  assign zero         = out_flags_o[FLAG_ZERO];
  assign fallback     = out_flags_o[FLAG_FALLBACK];
  assign exp_shown    = $signed(out_exp_o);
  // Every zero result and the invalid result: positive, K = 0, P = 1, X = 0.
  assign zero_fields  = !out_sign_o && coef_zero && out_point_o == POINT_ONE && out_exp_o == '0;

  a_coef_bcd :
  assert property (@(posedge clk_i) disable iff (rst_i) out_valid_o |-> bcd);

  a_coef_normalized :
  assert property (@(posedge clk_i) disable iff (rst_i)
      out_valid_o && !zero && !invalid |-> !leading_zero);

  a_zero_flag_is_zero_coef :
  assert property (@(posedge clk_i) disable iff (rst_i)
      out_valid_o && !invalid |-> zero == coef_zero);

  a_zero_result_fields :
  assert property (@(posedge clk_i) disable iff (rst_i)
      out_valid_o && zero |-> zero_fields && !overflow && !invalid && !fallback);

  a_invalid_alone :
  assert property (@(posedge clk_i) disable iff (rst_i)
      out_valid_o && invalid |-> out_flags_o == FLAG_W'(1 << FLAG_INVALID) && zero_fields);

  a_overflow_underflow_exclusive :
  assert property (@(posedge clk_i) disable iff (rst_i) out_valid_o |-> !(overflow && underflow));

  a_overflow_saturates :
  assert property (@(posedge clk_i) disable iff (rst_i)
      out_valid_o && overflow |-> inexact && all_nines && out_point_o == POINT_ONE
      && int'(exp_shown) == EMAX);

  a_underflow_flushes :
  assert property (@(posedge clk_i) disable iff (rst_i)
      out_valid_o && underflow |-> zero && inexact);

  a_exp_in_range :
  assert property (@(posedge clk_i) disable iff (rst_i)
      out_valid_o |-> int'(exp_shown) >= ENG_EXP_LOWEST && int'(exp_shown) <= EMAX);

endmodule
