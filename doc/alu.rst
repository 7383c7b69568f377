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

Carry lookahead structure
-------------------------

::

   a_i, x_i ──► operand select ──┐      b_i ──► 9's complement (SUB, SUBX, NINES, TENS)
                                 ▼                      │
          D + 1 digit cells (pcalc_alu_digit), all in parallel, from the operands alone:
          a + b' and a + b' + 1 with the add-six correction; G = (a + b' > 9), P = (a + b' = 9)
                │ (G, P) per digit                         │ sum0, sum1, 9c(sum0), 9c(sum1)
                ▼                                          │
          Kogge-Stone tree (pcalc_alu_prefix): group (G, P) of digits i..0
                │                                          │
                ├─► carry0[i] = G[i-1:0]                   │
                ├─► carry1[i] = G[i-1:0] | P[i-1:0]        ▼
                ├────────────────────────────────► per-digit select ──► result_o, x_o
                └─► whole-word groups ──► C, N, sign_o

The decode of ``op_i`` sets five controls: whether a (and, for ADDX and SUBX, X) enters the
adder, whether b enters as its 9's complement, the carry-in (one for SUB, SUBX and TENS),
and whether a missing carry out means a negative difference (SUB and SUBX). NINES and TENS
run 0 + 9c(b) through the same adder with carry-in zero and one. Codes outside the
operation table behave as ALU_PASS.

Each digit cell forms both candidate sums before any carry is known, so the tree and the
cells work in parallel and a digit's carry only drives a select. G and P never hold
together (a sum over nine is not nine), which keeps the group terms exclusive too:
G[i:j] = G[i:k] | P[i:k] & G[k-1:j] and P[i:j] = P[i:k] & P[k-1:j].

The tree is evaluated once. A carry-in of zero reaches digit i when the digits below
generate; a carry-in of one also reaches it when they all propagate. Both carry sets come
from the same group terms, one OR apart:

============================== =============== ============================================
operation and case             carry used      digit i of the result
============================== =============== ============================================
ADD, ADDX, NINES               carry0[i]       sum1 if the carry is set, else sum0
SUB, SUBX, TENS, S1 carries    carry1[i]       as above: the digit of S1 = a + 9c(b) + 1
SUB, SUBX, S1 does not carry   carry0[i]       9's complement of the digit of S0 = a + 9c(b)
============================== =============== ============================================

9c(S0) = 10^(D+1) - 1 - S0 = 10^(D+1) - S1, the magnitude of a negative difference, so the
negative correction is a per-digit complement behind a select and not a second carry
chain. The top digit of that magnitude is 0, as x_o of a negative SUBX requires.

Flags
~~~~~

===== =====================================================================================
flag  source
===== =====================================================================================
C     ADD: G[D-1:0], the carry into the extension digit; ADDX: G[D:0]
N     SUB, SUBX: not (G[D:0] | P[D:0]), no carry out of S1's top digit. For SUB the top
      digit is 0 + 9, a pure propagate, so this is the carry out of the D digits.
Z     without the tree: if digits 0..i-1 of the result are zero, the carry into digit i is
      digit i-1's own G | P (the carry-in for digit 0). That local carry picks digit i's
      zero0 or zero1, and an AND tree over the D digits gives Z. For SUB and SUBX this is
      a == b, so equal operands give +0 with Z set. PASS, SHL and SHR take Z from b's
      digits and digit_in_i directly.
bad   per operand digit, bit 3 and (bit 2 or bit 1), ORed over the D digits, for every op
===== =====================================================================================

C and N come from the tree's last level, Z from a path about as deep as a digit cell plus
a log2(D) AND tree. That matters because the sequencer's next-PC select uses them in the
same 2.5 ns clock.

Choice of tree
~~~~~~~~~~~~~~

At DIGITS = 16 the tree spans 17 digits:

============ ====== ================== ============= ============================
tree         levels AND-OR nodes       max fan-out   longest lateral wire
============ ====== ================== ============= ============================
Kogge-Stone  5      54                 2             16 digits
Sklansky     5      33                 9             8 digits
Brent-Kung   7      27                 2             8 digits
============ ====== ================== ============= ============================

Kogge-Stone has the fewest levels with a fan-out of two at every node, so each level is one
unbuffered AND-OR (an AO21 cell). Sklansky matches its depth, but the group of digits 7..0
drives nine loads, which costs a buffer stage on the way to the upper eight digits'
carries. Brent-Kung halves the nodes but adds two AND-OR levels to C and N.
The price of Kogge-Stone is wiring: 54 nodes, each taking two bits from a lower digit, with
lateral runs up to 16 digits. That is about 160 two-input gates and 108 lateral wires, small
next to the 17 digit cells, so depth and fan-out win at this width.

Logic depth
~~~~~~~~~~~

``make alu-depth`` synthesizes ``pcalc_alu`` with Yosys (``synth -flatten``, then
``abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX``) and reports the longest path
(``ltp -noff``) in gates of that set, from any input to any output:

======= ===================================
DIGITS  gates on the longest path
======= ===================================
16      32
12      28
3       25
======= ===================================

From 3 to 16 digits the path grows by seven gates, mostly the tree's three extra levels,
where the listings' ripple chain would add two or more gates per digit.
This is a logic-depth count after generic mapping, not a timed ASAP7 path: cell delays,
loads and wires are not in it, and the ASAP7 slack is the layout flow's figure.
