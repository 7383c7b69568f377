// pnorm_shift: digit barrel shifter that moves the coefficient's leading digit to the top,
// in log2 stages of 2:1 digit multiplexers, and splits the result into the OUT_DIGITS
// window, the round digit after it and the sticky bit of every digit after that.
module pnorm_shift
  import pnorm_pkg::*;
#(
    parameter int IN_DIGITS  = IN_DIGITS_DEFAULT,
    parameter int OUT_DIGITS = OUT_DIGITS_DEFAULT
) (
    pnorm_shift_if.unit shift
);

  localparam int LZC_W = $clog2(IN_DIGITS + 1);
  // Zeros extend the coefficient below digit 0 so that a window and a round digit always
  // exist, whatever the two widths.
  localparam int EXT_DIGITS = (IN_DIGITS > OUT_DIGITS + 1) ? IN_DIGITS : OUT_DIGITS + 1;
  localparam int PAD_DIGITS = EXT_DIGITS - IN_DIGITS;
  localparam int STICKY_DIGITS = EXT_DIGITS - OUT_DIGITS - 1;

  // Stage j moves the value up by 2^j digits when bit j of the amount is set; zeros enter
  // at digit 0, and digits shifted past the top are dropped, so an amount of IN_DIGITS or
  // more leaves only zeros.
  for (genvar stage = 0; stage <= LZC_W; stage++) begin : g_stage
    logic [EXT_DIGITS-1:0][DIGIT_W-1:0] value;
    if (stage == 0) begin : g_input
      if (PAD_DIGITS > 0) begin : g_pad
        assign value = {shift.coef, {(DIGIT_W * PAD_DIGITS) {1'b0}}};
      end else begin : g_no_pad
        assign value = shift.coef;
      end
    end else begin : g_move
      localparam int STEP = 1 << (stage - 1);
      logic [EXT_DIGITS-1:0][DIGIT_W-1:0] moved;
      if (STEP < EXT_DIGITS) begin : g_step
        assign moved = {g_stage[stage-1].value[EXT_DIGITS-1-STEP:0], {(DIGIT_W * STEP) {1'b0}}};
      end else begin : g_clear
        assign moved = '0;
      end
      assign value = shift.amount[stage-1] ? moved : g_stage[stage-1].value;
    end
  end

  logic [EXT_DIGITS-1:0][DIGIT_W-1:0] normalized;

  assign normalized = g_stage[LZC_W].value;
  assign shift.window = normalized[EXT_DIGITS-1-:OUT_DIGITS];
  assign shift.round_digit = normalized[STICKY_DIGITS];

  if (STICKY_DIGITS > 0) begin : g_sticky
    assign shift.sticky = |normalized[STICKY_DIGITS-1:0];
  end else begin : g_no_sticky
    assign shift.sticky = 1'b0;
  end

endmodule
