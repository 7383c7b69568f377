// pnorm_round: the round digit, the rest and the odd bit at the kept position, and the
// round-up decision for the five modes. Each position test is a compare of keep against a
// constant, so no subtractor sits in front of the digit selects.
module pnorm_round
  import pnorm_pkg::*;
#(
    parameter int OUT_DIGITS = OUT_DIGITS_DEFAULT
) (
    pnorm_round_if.unit round
);

  localparam int KEEP_W = $clog2(OUT_DIGITS + 1);
  // The window with the round digit appended below it: position 0 is the round digit and
  // position i + 1 is window digit i. With t = OUT_DIGITS - keep, position t holds the
  // round digit r, positions below t the rest, and position t + 1 the last kept digit.
  localparam int POSITIONS = OUT_DIGITS + 1;

  logic [POSITIONS-1:0][DIGIT_W-1:0] position_digit;
  logic [POSITIONS-1:0]              at_round;  // position == t
  logic [POSITIONS-1:0]              under_round;  // position < t
  logic [POSITIONS-1:0]              nonzero;

  assign position_digit = {round.window, round.round_digit};

  for (genvar position = 0; position < POSITIONS; position++) begin : g_position
    localparam logic [KEEP_W-1:0] KEEP_AT = KEEP_W'(OUT_DIGITS - position);
    assign at_round[position] = round.keep == KEEP_AT;
    if (position < OUT_DIGITS) begin : g_under
      assign under_round[position] = round.keep < KEEP_AT;
    end else begin : g_top
      // The top window digit is kept whenever anything is: keep < 0 never holds.
      assign under_round[position] = 1'b0;
    end
    assign nonzero[position] = |position_digit[position];
  end

  // A window digit is discarded exactly when it sits below the last kept place.
  assign round.skip = under_round[OUT_DIGITS-1:0];

  logic [DIGIT_W-1:0] window_round_digit;
  logic               window_rest;
  logic               window_odd;

  always_comb begin
    window_round_digit = '0;
    for (int position = 0; position < POSITIONS; position++) begin
      window_round_digit |= at_round[position] ? position_digit[position] : '0;
    end
  end

  assign window_rest = round.sticky | (|(under_round & nonzero));

  // Bit 0 of the digit one position above t; none when keep is 0.
  always_comb begin
    window_odd = 1'b0;
    for (int position = 1; position < POSITIONS; position++) begin
      window_odd |= at_round[position-1] & position_digit[position][0];
    end
  end

  // A FIX value under a tenth of 10^-d: nothing kept, round digit 0, a non-zero rest.
  logic [DIGIT_W-1:0] round_digit;
  logic               rest;
  logic               odd;

  assign round_digit = round.below ? DIGIT_ZERO : window_round_digit;
  assign rest = round.below | window_rest;
  assign odd = ~round.below & window_odd;

  logic above_half;
  logic at_half;

  assign above_half = round_digit > DIGIT_HALF;
  assign at_half = round_digit == DIGIT_HALF;
  assign round.inexact = (round_digit != DIGIT_ZERO) | rest;

  always_comb begin
    case (round.rnd)
      RND_HALF_EVEN: round.round_up = above_half | (at_half & (rest | odd));
      RND_DOWN: round.round_up = 1'b0;
      RND_CEILING: round.round_up = round.inexact & ~round.sign;
      RND_FLOOR: round.round_up = round.inexact & round.sign;
      default: round.round_up = above_half | at_half;
    endcase
  end

endmodule
