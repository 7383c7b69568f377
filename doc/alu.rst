Arithmetic unit
===============

``pcalc_alu`` is combinational, DIGITS digits wide plus the extension digit X for ADDX and
SUBX, so its adder is D + 1 digits. Every operation is one clock at DIGITS = 16.

Ports
-----

=================== ===== ==================================================================
port                dir   meaning
=================== ===== ==================================================================
op_i                in    ``alu_op_e``
a_i[4D-1:0]         in    first operand (rd)
b_i[4D-1:0]         in    second operand (rs)
x_i[3:0]            in    extension digit X (ADDX, SUBX top digit of a)
digit_in_i[3:0]     in    digit shifted in by SHL/SHR
result_o[4D-1:0]    out   D-digit result
x_o[3:0]            out   new X: ADDX/SUBX top digit; SHL b[D-1]; SHR b[0]; else x_i
sign_o[3:0]         out   0001 for an ADD/ADDX carry, 1110 for a negative SUB/SUBX, else 0000
formatted_o[4D+3:0] out   {sign_o, result_o}: the documents' result format
carry_o             out   C: carry out of an ADD (D digits) or ADDX (D + 1 digits)
zero_o              out   Z: result_o is zero
negative_o          out   N: SUB a < b, SUBX {x,a} < b
a_bad_o, b_bad_o    out   a_i / b_i holds a nibble over 9 (within the D digits)
=================== ===== ==================================================================

=========== ===========================================================================
op          result_o
=========== ===========================================================================
ALU_ADD     a + b mod 10^D
ALU_SUB     abs(a - b)
ALU_ADDX    {x,a} + b: low D digits (x_o the top digit)
ALU_SUBX    abs({x,a} - b): low D digits (x_o the top digit)
ALU_NINES   9c(b)
ALU_TENS    10c(b) mod 10^D
ALU_PASS    b
ALU_SHL     {b[D-2:0], digit_in}
ALU_SHR     {digit_in, b[D-1:1]}
=========== ===========================================================================

C and N are 0 for the operations that do not define them; results for non-BCD operands
are unspecified (the sequencer never commits them).

Algorithm
---------

Per digit the listings' BCD adder (section 5-1-3): a 4-bit binary add, then six more when
the binary sum carries out or exceeds nine. Subtraction adds the 9's complement of the
subtrahend (section 5-1-4) with a carry-in of one; no carry out means a negative result,
given as magnitude and sign.

Carry between digits uses digit-level lookahead instead of the listings' ripple chain.
Each digit cell forms, from its operand digits alone, a generate (binary sum over nine)
and a propagate (sum exactly nine), and both candidate sum digits, for carry-in 0 and 1.
A parallel-prefix tree over the D + 1 (generate, propagate) pairs gives every digit's
carry-in, which selects its candidate.

For subtraction the same tree yields, from one pass, S1 = a + 9c(b) + 1 (carry-in one) and
S0 = a + 9c(b) (carry-in zero), digit by digit. The result is S1 when it carries out and
9c(S0) otherwise: 9c(S0) is the 10's complement of S1, so the negative correction adds no
second carry chain in series.

The result format matches the listings' ``bcd_add_sub`` (section 5-1-10) bit for bit at
DIGITS = 3: a 16-bit word, bits 15..13 all ones for a negative result, bit 12 the carry of
an addition, bits 11..0 the three digits. At other widths the sign nibble sits just above
the D digits. Equal operands subtracted give positive zero.

One difference from the listings: their negative correction (section 5-1-7) adds one to
the 9's complement of the low digit and drops that digit's carry, so a negative difference
that is a multiple of ten comes out wrong: 100 - 200 gives minus 090 there. This block
propagates the carry, so 100 - 200 gives minus 100, and every result equals the true
decimal result.
