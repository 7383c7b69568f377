// pcalc_alu: combinational BCD arithmetic unit, DIGITS digits plus the extension digit X, with
// digit-level parallel-prefix carry lookahead and the listings' result format.
module pcalc_alu
  import pcalc_pkg::*;
#(
    parameter int DIGITS = DIGITS_DEFAULT
) (
    input  alu_op_e                      op_i,
    input  logic    [DIGIT_W*DIGITS-1:0] a_i,
    input  logic    [DIGIT_W*DIGITS-1:0] b_i,
    input  logic    [       DIGIT_W-1:0] x_i,
    input  logic    [       DIGIT_W-1:0] digit_in_i,
    output logic    [DIGIT_W*DIGITS-1:0] result_o,
    output logic    [       DIGIT_W-1:0] x_o,
    output logic    [       DIGIT_W-1:0] sign_o,
    output logic    [DIGIT_W*DIGITS+3:0] formatted_o,
    output logic                         carry_o,
    output logic                         zero_o,
    output logic                         negative_o,
    output logic                         a_bad_o,
    output logic                         b_bad_o
);

  if (DIGITS < DIGITS_MIN || DIGITS > DIGITS_MAX) begin : g_digits_out_of_range
    $fatal(1, "pcalc_alu: DIGITS=%0d is outside the specification's range", DIGITS);
  end

  // The adder has one digit more than the word: the extension digit X for ADDX and SUBX.
  localparam int ADDER_DIGITS = DIGITS + 1;

  typedef enum logic [1:0] {
    RESULT_SUM,
    RESULT_PASS,
    RESULT_SHL,
    RESULT_SHR
  } result_src_e;

  // Decoded controls.
  result_src_e result_src;
  logic        use_a;  // operand a enters the adder (else zero: NINES, TENS)
  logic        extended;  // X is the adder's top digit of a, and x_o its top result digit
  logic        complement_b;  // the 9's complement of b enters the adder
  logic        carry_in_one;  // result is S1 = a + 9c(b) + 1
  logic        negative_fix;  // subtraction: no carry out gives 9c(S0), the magnitude
  logic        carry_word;  // C is the carry out of the D digits (ADD)
  logic        carry_extended;  // C is the carry out of the D + 1 digits (ADDX)

  always_comb begin
    result_src     = RESULT_SUM;
    use_a          = 1'b1;
    extended       = 1'b0;
    complement_b   = 1'b0;
    carry_in_one   = 1'b0;
    negative_fix   = 1'b0;
    carry_word     = 1'b0;
    carry_extended = 1'b0;
    case (op_i)
      ALU_ADD: begin
        carry_word = 1'b1;
      end
      ALU_SUB: begin
        complement_b = 1'b1;
        carry_in_one = 1'b1;
        negative_fix = 1'b1;
      end
      ALU_ADDX: begin
        extended       = 1'b1;
        carry_extended = 1'b1;
      end
      ALU_SUBX: begin
        extended     = 1'b1;
        complement_b = 1'b1;
        carry_in_one = 1'b1;
        negative_fix = 1'b1;
      end
      ALU_NINES: begin
        use_a        = 1'b0;
        complement_b = 1'b1;
      end
      ALU_TENS: begin
        use_a        = 1'b0;
        complement_b = 1'b1;
        carry_in_one = 1'b1;
      end
      ALU_SHL: begin
        result_src = RESULT_SHL;
      end
      ALU_SHR: begin
        result_src = RESULT_SHR;
      end
      // ALU_PASS, and the codes the specification leaves undefined: b unchanged, no flags.
      default: begin
        result_src = RESULT_PASS;
      end
    endcase
  end

  // Digit cells.
  logic [ADDER_DIGITS-1:0][DIGIT_W-1:0] adder_a;
  logic [ADDER_DIGITS-1:0][DIGIT_W-1:0] adder_b;
  logic [ADDER_DIGITS-1:0][DIGIT_W-1:0] sum0;
  logic [ADDER_DIGITS-1:0][DIGIT_W-1:0] sum1;
  logic [ADDER_DIGITS-1:0][DIGIT_W-1:0] sum0_nines;
  logic [ADDER_DIGITS-1:0][DIGIT_W-1:0] sum1_nines;
  logic [ADDER_DIGITS-1:0]              digit_gen;
  logic [ADDER_DIGITS-1:0]              digit_prop;
  logic [ADDER_DIGITS-1:0]              digit_zero0;
  logic [ADDER_DIGITS-1:0]              digit_zero1;

  assign adder_a[DIGITS-1:0] = use_a ? a_i : '0;
  assign adder_a[DIGITS]     = extended ? x_i : '0;
  assign adder_b[DIGITS-1:0] = b_i;
  assign adder_b[DIGITS]     = '0;

  for (genvar digit = 0; digit < ADDER_DIGITS; digit++) begin : g_digit
    pcalc_alu_digit u_digit (
        .a_i           (adder_a[digit]),
        .b_i           (adder_b[digit]),
        .complement_b_i(complement_b),
        .gen_o         (digit_gen[digit]),
        .prop_o        (digit_prop[digit]),
        .sum0_o        (sum0[digit]),
        .sum1_o        (sum1[digit]),
        .sum0_nines_o  (sum0_nines[digit]),
        .sum1_nines_o  (sum1_nines[digit]),
        .zero0_o       (digit_zero0[digit]),
        .zero1_o       (digit_zero1[digit])
    );
  end

  // One prefix pass serves both carry-ins: the carry into digit i is the group generate of
  // digits i-1..0 for carry-in zero, and group generate or group propagate for carry-in one.
  logic [ADDER_DIGITS-1:0] group_gen;
  logic [ADDER_DIGITS-1:0] group_prop;
  logic [ADDER_DIGITS-1:0] carry0;
  logic [ADDER_DIGITS-1:0] carry1;

  pcalc_alu_prefix #(
      .WIDTH(ADDER_DIGITS)
  ) u_prefix (
      .gen_i       (digit_gen),
      .prop_i      (digit_prop),
      .group_gen_o (group_gen),
      .group_prop_o(group_prop)
  );

  assign carry0 = {group_gen[ADDER_DIGITS-2:0], 1'b0};
  assign carry1 = {group_gen[ADDER_DIGITS-2:0] | group_prop[ADDER_DIGITS-2:0], 1'b1};

  // Whole-word signals straight from the tree. S1 carries out of the D + 1 digits exactly
  // when the difference is not negative (for SUB the top digit, 0 + 9, only propagates).
  logic s1_carry_out;
  logic negative;

  assign s1_carry_out = group_gen[DIGITS] | group_prop[DIGITS];
  assign negative = negative_fix & ~s1_carry_out;

  // Each digit's carry selects its candidate; a negative difference takes 9c(S0) digit by
  // digit, which is the 10's complement of S1, with no second carry chain.
  logic [ADDER_DIGITS-1:0][DIGIT_W-1:0] sum_digit;

  for (genvar digit = 0; digit < ADDER_DIGITS; digit++) begin : g_select
    logic [DIGIT_W-1:0] positive_digit;
    logic [DIGIT_W-1:0] magnitude_digit;
    logic               carry_selected;

    assign carry_selected   = carry_in_one ? carry1[digit] : carry0[digit];
    assign positive_digit   = carry_selected ? sum1[digit] : sum0[digit];
    assign magnitude_digit  = carry0[digit] ? sum1_nines[digit] : sum0_nines[digit];
    assign sum_digit[digit] = negative ? magnitude_digit : positive_digit;
  end

  // Zero without waiting for the tree: if digits below i are all zero, the carry into digit
  // i is the carry out of digit i-1 with a zero result digit, which is its own generate or
  // propagate. That local carry selects digit i's zero candidate; one AND tree ends it.
  // For subtraction this is a == b, so equal operands give +0 with Z set.
  logic [DIGITS-1:0] zero_carry;
  logic [DIGITS-1:0] digit_zero;
  logic              sum_zero;

  assign zero_carry = {digit_gen[DIGITS-2:0] | digit_prop[DIGITS-2:0], carry_in_one};

  for (genvar digit = 0; digit < DIGITS; digit++) begin : g_zero
    assign digit_zero[digit] = zero_carry[digit] ? digit_zero1[digit] : digit_zero0[digit];
  end

  assign sum_zero = &digit_zero;

  // The extension digit's zero candidates: Z covers the D digits only.
  logic unused_extension_zero;
  assign unused_extension_zero = digit_zero0[DIGITS] ^ digit_zero1[DIGITS];

  // Moves and shifts, and their zero flags from b's digits directly.
  logic [DIGITS-1:0][DIGIT_W-1:0] b_digit;
  logic [DIGITS-1:0]              b_digit_zero;
  logic [DIGITS-1:0]              b_digit_bad;
  logic [DIGITS-1:0][DIGIT_W-1:0] a_digit;
  logic [DIGITS-1:0]              a_digit_bad;
  logic                           digit_in_zero;

  assign b_digit = b_i;
  assign a_digit = a_i;
  assign digit_in_zero = (digit_in_i == '0);

  for (genvar digit = 0; digit < DIGITS; digit++) begin : g_operand
    assign b_digit_zero[digit] = (b_digit[digit] == '0);
    // A nibble over nine: bit 3 with bit 2 or bit 1.
    assign a_digit_bad[digit]  = a_digit[digit][3] & (a_digit[digit][2] | a_digit[digit][1]);
    assign b_digit_bad[digit]  = b_digit[digit][3] & (b_digit[digit][2] | b_digit[digit][1]);
  end

  assign a_bad_o = |a_digit_bad;
  assign b_bad_o = |b_digit_bad;

  always_comb begin
    case (result_src)
      RESULT_SUM: begin
        result_o = sum_digit[DIGITS-1:0];
        zero_o   = sum_zero;
        x_o      = extended ? sum_digit[DIGITS] : x_i;
      end
      RESULT_SHL: begin
        result_o = {b_digit[DIGITS-2:0], digit_in_i};
        zero_o   = (&b_digit_zero[DIGITS-2:0]) & digit_in_zero;
        x_o      = b_digit[DIGITS-1];
      end
      RESULT_SHR: begin
        result_o = {digit_in_i, b_digit[DIGITS-1:1]};
        zero_o   = (&b_digit_zero[DIGITS-1:1]) & digit_in_zero;
        x_o      = b_digit[0];
      end
      default: begin
        result_o = b_i;
        zero_o   = &b_digit_zero;
        x_o      = x_i;
      end
    endcase
  end

  // C: carry-in zero, so the carry out is a group generate: of the D digits for ADD, of the
  // D + 1 digits for ADDX.
  assign carry_o = (carry_word & group_gen[DIGITS-1]) | (carry_extended & group_gen[DIGITS]);
  assign negative_o = negative;

  always_comb begin
    if (carry_o) begin
      sign_o = SIGN_CARRY;
    end else if (negative) begin
      sign_o = SIGN_NEGATIVE;
    end else begin
      sign_o = SIGN_POSITIVE;
    end
  end

  assign formatted_o = {sign_o, result_o};

endmodule
