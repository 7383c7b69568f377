// pcalc_alu_ripple_ref: reference arithmetic unit for equivalence checks of pcalc_alu, written
// from the specification and the listings' ripple-carry BCD adder/subtractor (section 5-1):
// one digit adder per digit with the carry rippling digit to digit, the 9's complement of the
// subtrahend and the listings' negative correction. Shared by the formal proof and the checker.
module pcalc_alu_ripple_ref
  import pcalc_pkg::*;
#(
    parameter int DIGITS = DIGITS_DEFAULT
) (
    input  alu_op_e                      op_i,
    input  logic    [DIGIT_W*DIGITS-1:0] a_i,
    input  logic    [DIGIT_W*DIGITS-1:0] b_i,
    input  logic    [       DIGIT_W-1:0] x_i,
    input  logic    [       DIGIT_W-1:0] digit_in_i,
    output logic    [DIGIT_W*DIGITS-1:0] ref_result,
    output logic    [       DIGIT_W-1:0] ref_x,
    output logic    [       DIGIT_W-1:0] ref_sign,
    output logic                         ref_carry,
    output logic                         ref_zero,
    output logic                         ref_negative,
    output logic                         ref_a_bad,
    output logic                         ref_b_bad
);

  // The word plus the extension digit X, which is the top digit of ADDX and SUBX.
  localparam int ADDER_DIGITS = DIGITS + 1;
  localparam logic [DIGIT_W-1:0] DIGIT_ZERO = 4'd0;
  localparam logic [DIGIT_W-1:0] DIGIT_NINE = 4'd9;
  localparam logic [DIGIT_W-1:0] DIGIT_TEN = 4'd10;
  localparam logic [DIGIT_W-1:0] DECIMAL_ADJUST = 4'd6;

  // Listing 5-1-3, one BCD digit: a 4-bit binary add with carry-in, then six more when the
  // binary add carries out or its sum is over nine; that condition is the decimal carry.
  // Returns {decimal carry, sum digit}.
  function automatic logic [DIGIT_W:0] bcd_digit_add(
      input logic [DIGIT_W-1:0] augend, input logic [DIGIT_W-1:0] addend, input logic carry_in);
    logic [  DIGIT_W:0] binary_sum;
    logic               decimal_carry;
    logic [DIGIT_W-1:0] adjusted;
    binary_sum = {1'b0, augend} + {1'b0, addend} + {{DIGIT_W{1'b0}}, carry_in};
    decimal_carry = binary_sum[DIGIT_W] || (binary_sum[DIGIT_W-1:0] > DIGIT_NINE);
    adjusted = binary_sum[DIGIT_W-1:0] + (decimal_carry ? DECIMAL_ADJUST : DIGIT_ZERO);
    return {decimal_carry, adjusted};
  endfunction

  // Listing 5-1-4 by its definition, nine minus the digit, not by the listing's gates.
  function automatic logic [DIGIT_W-1:0] nines_digit(input logic [DIGIT_W-1:0] digit);
    return DIGIT_NINE - digit;
  endfunction

  logic is_add;
  logic is_subtract;
  logic is_extended;
  logic [ADDER_DIGITS-1:0][DIGIT_W-1:0] minuend;
  logic [ADDER_DIGITS-1:0][DIGIT_W-1:0] subtrahend;
  logic [ADDER_DIGITS-1:0][DIGIT_W-1:0] addend;
  logic [ADDER_DIGITS-1:0][DIGIT_W-1:0] raw_sum;
  logic sum_carry;
  logic word_carry_out;
  logic [ADDER_DIGITS-1:0][DIGIT_W-1:0] corrected;
  logic correct_carry;
  logic adder_carry_out;
  logic difference_negative;
  logic [ADDER_DIGITS-1:0][DIGIT_W-1:0] arithmetic_digits;
  logic [DIGITS-1:0][DIGIT_W-1:0] b_digit;
  logic [DIGITS-1:0][DIGIT_W-1:0] a_digit;
  logic [DIGITS-1:0][DIGIT_W-1:0] nines_word;
  logic [DIGITS-1:0][DIGIT_W-1:0] tens_word;
  logic lower_digits_zero;

  assign a_digit = a_i;
  assign b_digit = b_i;
  assign is_add = (op_i == ALU_ADD) || (op_i == ALU_ADDX);
  assign is_subtract = (op_i == ALU_SUB) || (op_i == ALU_SUBX);
  assign is_extended = (op_i == ALU_ADDX) || (op_i == ALU_SUBX);

  // The adder/subtractor: listing 5-1-6 widened to the word, carry-in one for subtraction as
  // in listing 5-1-10. ADDX and SUBX put X over a and a zero digit over b, one digit more.
  // The carry ripples digit to digit through one variable, as through the listing's cc wires.
  always_comb begin
    for (int digit = 0; digit < DIGITS; digit++) begin
      minuend[digit]    = a_digit[digit];
      subtrahend[digit] = b_digit[digit];
    end
    minuend[DIGITS]    = is_extended ? x_i : DIGIT_ZERO;
    subtrahend[DIGITS] = DIGIT_ZERO;
    sum_carry = is_subtract;
    word_carry_out = 1'b0;
    for (int digit = 0; digit < ADDER_DIGITS; digit++) begin
      // Listing 5-1-5: the 9's complement of the subtrahend digit when subtracting.
      addend[digit] = is_subtract ? nines_digit(subtrahend[digit]) : subtrahend[digit];
      {sum_carry, raw_sum[digit]} = bcd_digit_add(minuend[digit], addend[digit], sum_carry);
      if (digit == DIGITS - 1) begin
        word_carry_out = sum_carry;
      end
    end
    adder_carry_out = is_extended ? sum_carry : word_carry_out;
  end

  // No carry out of a subtraction is a negative difference (listing 5-1-10). The correction
  // is listing 5-1-7: the low digit becomes zero plus its 9's complement plus one, through a
  // digit adder, and every other digit its 9's complement.
  // Documented difference from the listings: they drop the low digit's carry, so a negative
  // multiple of ten comes out wrong (100 - 200 gives minus 090). The block propagates it:
  // here each higher digit's adder takes the carry from the digit below, which makes the
  // correction the 10's complement of the whole difference, the true decimal magnitude.
  assign difference_negative = is_subtract && !adder_carry_out;

  always_comb begin
    correct_carry = 1'b1;
    for (int digit = 0; digit < ADDER_DIGITS; digit++) begin
      {correct_carry, corrected[digit]} =
          bcd_digit_add(DIGIT_ZERO, nines_digit(raw_sum[digit]), correct_carry);
    end
  end

  assign arithmetic_digits = difference_negative ? corrected : raw_sum;

  // NINE: every digit's 9's complement. TEN: 10^D - b modulo 10^D, digit by digit from the
  // low end: zeros stay zero up to the lowest nonzero digit d, which becomes ten minus d, and
  // every digit above it becomes its 9's complement.
  always_comb begin
    lower_digits_zero = 1'b1;
    for (int digit = 0; digit < DIGITS; digit++) begin
      nines_word[digit] = nines_digit(b_digit[digit]);
      if (lower_digits_zero) begin
        tens_word[digit] = (b_digit[digit] == DIGIT_ZERO) ? DIGIT_ZERO : DIGIT_TEN - b_digit[digit];
      end else begin
        tens_word[digit] = nines_digit(b_digit[digit]);
      end
      lower_digits_zero = lower_digits_zero && (b_digit[digit] == DIGIT_ZERO);
    end
  end

  // The operation table of the specification; codes outside it behave as ALU_PASS.
  always_comb begin
    ref_x = x_i;
    case (op_i)
      ALU_ADD, ALU_SUB: begin
        ref_result = arithmetic_digits[DIGITS-1:0];
      end
      ALU_ADDX, ALU_SUBX: begin
        ref_result = arithmetic_digits[DIGITS-1:0];
        ref_x      = arithmetic_digits[DIGITS];
      end
      ALU_NINES: begin
        ref_result = nines_word;
      end
      ALU_TENS: begin
        ref_result = tens_word;
      end
      ALU_SHL: begin
        ref_result = {b_digit[DIGITS-2:0], digit_in_i};
        ref_x      = b_digit[DIGITS-1];
      end
      ALU_SHR: begin
        ref_result = {digit_in_i, b_digit[DIGITS-1:1]};
        ref_x      = b_digit[0];
      end
      default: begin
        ref_result = b_i;
      end
    endcase
  end

  // C is an addition's carry out (listing 5-1-10: not sel and co), N a negative difference.
  assign ref_carry = is_add && adder_carry_out;
  assign ref_negative = difference_negative;
  assign ref_zero = (ref_result == '0);

  // Listing 5-1-10's bits 15..13 and 12 at any width: {N, N, N, C}. C and N never hold
  // together, so the nibble is 0000, 0001 or 1110.
  assign ref_sign = {ref_negative, ref_negative, ref_negative, ref_carry};

  // A bad operand has a nibble over nine within the D digits.
  always_comb begin
    ref_a_bad = 1'b0;
    ref_b_bad = 1'b0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      ref_a_bad = ref_a_bad || (a_digit[digit] > DIGIT_NINE);
      ref_b_bad = ref_b_bad || (b_digit[digit] > DIGIT_NINE);
    end
  end

endmodule
