// pcalc_alu_digit: one digit of the arithmetic unit. The listings' BCD adder (4-bit binary add,
// plus six on a binary carry or a sum over nine) evaluated for both carry-ins, with the digit's
// generate and propagate for the carry lookahead and the 9's complement of each candidate.
module pcalc_alu_digit
  import pcalc_pkg::*;
(
    input  logic [DIGIT_W-1:0] a_i,
    input  logic [DIGIT_W-1:0] b_i,
    input  logic               complement_b_i,
    output logic               gen_o,
    output logic               prop_o,
    output logic [DIGIT_W-1:0] sum0_o,
    output logic [DIGIT_W-1:0] sum1_o,
    output logic [DIGIT_W-1:0] sum0_nines_o,
    output logic [DIGIT_W-1:0] sum1_nines_o,
    output logic               zero0_o,
    output logic               zero1_o
);

  localparam logic [DIGIT_W:0] BINARY_NINE = 5'd9;
  localparam logic [DIGIT_W:0] BINARY_ONE = 5'd1;

  // The listings' 9's complement gates; valid for BCD digits, as the rest of the cell.
  function automatic logic [DIGIT_W-1:0] nines_complement(input logic [DIGIT_W-1:0] digit);
    nines_complement = {
      ~digit[3] & ~digit[2] & ~digit[1], digit[2] ^ digit[1], digit[1], ~digit[0]
    };
  endfunction

  logic [DIGIT_W-1:0] addend;
  logic [  DIGIT_W:0] binary_sum0;
  logic [  DIGIT_W:0] binary_sum1;
  logic               decimal_carry0;
  logic               decimal_carry1;

  assign addend = complement_b_i ? nines_complement(b_i) : b_i;

  // Both carry-ins are formed from the operands alone, so the cell settles while the prefix
  // tree works and the digit's carry only selects between them.
  assign binary_sum0 = {1'b0, a_i} + {1'b0, addend};
  assign binary_sum1 = binary_sum0 + BINARY_ONE;
  // The listings' add-six detect: a binary carry out, or bits 3 and 2, or bits 3 and 1.
  assign decimal_carry0 = binary_sum0[4] | (binary_sum0[3] & binary_sum0[2])
      | (binary_sum0[3] & binary_sum0[1]);
  assign decimal_carry1 = binary_sum1[4] | (binary_sum1[3] & binary_sum1[2])
      | (binary_sum1[3] & binary_sum1[1]);

  // The six is added in four bits, as the listings' second adder whose carry goes unused;
  // the digit's decimal carry is the detect above.
  assign sum0_o = binary_sum0[DIGIT_W-1:0] + {1'b0, decimal_carry0, decimal_carry0, 1'b0};
  assign sum1_o = binary_sum1[DIGIT_W-1:0] + {1'b0, decimal_carry1, decimal_carry1, 1'b0};
  assign sum0_nines_o = nines_complement(sum0_o);
  assign sum1_nines_o = nines_complement(sum1_o);

  // Generate: the digit carries whatever its carry-in. Propagate: it carries only on a
  // carry-in. The two never hold together, which the group terms of the prefix tree rely on.
  assign gen_o = decimal_carry0;
  assign prop_o = (binary_sum0 == BINARY_NINE);

  assign zero0_o = (sum0_o == '0);
  assign zero1_o = (sum1_o == '0);

endmodule
