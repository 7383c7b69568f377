pundit_norm 1.0: decimal normalizer
===================================

``pundit_norm`` is a companion block of the same chip family, usable alone. It takes a raw
decimal result, as a multiply or divide leaves it (a wide BCD integer coefficient and a
power-of-ten exponent), and turns it into what a calculator displays: OUT_DIGITS digits
with the leading digit non-zero, a decimal point position and an exponent, rounded in one
of five modes and presented in scientific (SCI), engineering (ENG) or fixed-point (FIX)
notation. It has no host port: a valid/ready stream in, a valid/ready stream out, and the
format, precision, rounding mode and a tag travel with each operand. This chapter is
version 1.0 of the block, its release: the verification and physical sections give what
was run on it.

One clock ``clk_i`` (400 MHz on ASAP7, slow corner), one synchronous active-high reset
``rst_i``. One operand is accepted every clock, every result is presented 4 clocks after its
operand was accepted (later only under back-pressure), and every output is a flop.

::

   in_* ──► pnorm_input ──op_bus──► pnorm_stage_a ──lz_bus──► pnorm_stage_b ──sh_bus──┐
            skid entry,             BCD check, zero,          digit shift, rounding    │
            rank 1                  leading-zero count,       position, exponent       │
                                    decode (rank 2)           (rank 3)                 │
   ┌───────────────────────────────────────────────────────────────────────────────────┘
   └──► pnorm_stage_c ──rnd_bus──► pnorm_stage_d ──► out_*
        round digit, decision,     renormalise, ENG and FIX placement,
        increment (rank 4)         fallback, range, result select (rank 5)

   ready runs the other way, from out_ready_i through every bus to in_ready_o's flop.

Parameters
----------

========== ======= ======================================= ==========================================
name       default legal range                             meaning
========== ======= ======================================= ==========================================
IN_DIGITS  24      4 .. 32                                 BCD digits of the input coefficient
OUT_DIGITS 12      3 .. 16                                 BCD digits of the output coefficient
EXP_W      10      6 .. 16                                 bits of the input and output exponents
EMIN       -99     2 - 2^(EXP_W-1) .. 1 - OUT_DIGITS       smallest exponent of a non-zero result
EMAX       99      OUT_DIGITS - 1 .. 2^(EXP_W-1) - 1       largest exponent of a result
TAG_W      8       1 .. 32                                 bits of the tag carried with each operand
========== ======= ======================================= ==========================================

Elaboration fails (``$fatal``) outside any range. EMIN's lower bound lets ENG present
EMIN - 2 in EXP_W bits; the bounds next to OUT_DIGITS keep every FIX result that fits the
field inside EMIN .. EMAX, so FIX never overflows or underflows unless it falls back to
SCI. The package ``pnorm_pkg`` holds the ranges, the defaults and the bound functions.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 6 68

   * - port
     - dir
     - meaning
   * - clk_i
     - in
     - the clock
   * - rst_i
     - in
     - synchronous reset, active high
   * - in_valid_i
     - in
     - an operand is offered
   * - in_ready_o
     - out
     - the block takes an offered operand at this edge; from a flop
   * - in_sign_i
     - in
     - 1 for a negative operand
   * - in_coef_i[4*IN_DIGITS-1:0]
     - in
     - coefficient C, BCD, digit i in bits 4i+3 .. 4i, digit 0 least significant
   * - in_exp_i[EXP_W-1:0]
     - in
     - exponent E, two's complement, any value
   * - in_format_i[1:0]
     - in
     - ``fmt_e``: 0 SCI, 1 ENG, 2 FIX; 3 is reserved and acts as SCI
   * - in_prec_i[4:0]
     - in
     - significant digits (SCI, ENG) or decimals (FIX); clamped, see below
   * - in_round_i[2:0]
     - in
     - ``rnd_e``: the rounding mode; 5 .. 7 are reserved and act as 0 (RND_HALF_UP)
   * - in_tag_i[TAG_W-1:0]
     - in
     - any value; comes back unchanged with the operand's result
   * - out_valid_o
     - out
     - a result is presented; from a flop
   * - out_ready_i
     - in
     - the consumer takes the presented result at this edge
   * - out_sign_o
     - out
     - 1 for a negative result (never for a zero result)
   * - out_coef_o[4*OUT_DIGITS-1:0]
     - out
     - coefficient K, BCD, digit OUT_DIGITS-1 (the top nibble) leading
   * - out_exp_o[EXP_W-1:0]
     - out
     - exponent X, two's complement: the power of ten a display shows
   * - out_point_o[5:0]
     - out
     - decimal point position P, two's complement: K's digits left of the point
   * - out_tag_o[TAG_W-1:0]
     - out
     - the operand's tag
   * - out_flags_o[5:0]
     - out
     - bit 0 inexact, 1 overflow, 2 underflow, 3 invalid, 4 zero, 5 fallback

All out_* signals are driven from flops of the output rank.

What the fields mean
--------------------

The input stands for x = (-1)^S × C × 10^E, with S = ``in_sign_i``, C the IN_DIGITS-digit
integer in ``in_coef_i`` and E = ``in_exp_i``. Leading zero digits are allowed and carry
no meaning; a coefficient of all zeros is the number zero whatever S and E are.

The output stands for

   y = (-1)^s × 0.K × 10^(P + X)

where K = k(OUT_DIGITS-1) k(OUT_DIGITS-2) ... k(0) are the digits of ``out_coef_o``,
0.K is K × 10^-OUT_DIGITS, P = ``out_point_o`` and X = ``out_exp_o``. The leading digit
k(OUT_DIGITS-1) is non-zero unless y is zero. The significant digits are left-aligned and
every digit after them is zero. A display shows the first P digits of K, the point, as
many further digits as the requested precision calls for and, for SCI and ENG, the
exponent X. For P ≤ 0 (FIX only) it shows "0.", then -P zeros, then K. The adjusted
exponent of y (its exponent in SCI) is always e = P + X - 1.

======== ====================== ====================== =====================================
format   P (``out_point_o``)    X (``out_exp_o``)      digits of K that may be non-zero
======== ====================== ====================== =====================================
SCI p    1                      e                      the first p
ENG p    (e mod 3) + 1: 1 .. 3  e - (e mod 3)          the first p (P may exceed p)
FIX d    e + 1, at most         0                      the first P + d (digits down to
         OUT_DIGITS - d                                10^-d)
======== ====================== ====================== =====================================

e mod 3 is 0, 1 or 2 for every e (floor division: -1 mod 3 = 2, so 0.5 in ENG is 500 E-3).

Precision
~~~~~~~~~

``in_prec_i`` is five bits, 0 to 31. Values outside a format's range are clamped, with
no flag:

========= ===================== ======================================================
format    meaning of prec       value used
========= ===================== ======================================================
SCI, ENG  significant digits p  p = 1 for 0; p = OUT_DIGITS above OUT_DIGITS
FIX       decimals d            d = OUT_DIGITS - 1 above OUT_DIGITS - 1; 0 is legal
========= ===================== ======================================================

FIX therefore always leaves at least one integer position, so a value under 1 always
fits.

Formats
-------

All examples are at the defaults (IN_DIGITS 24, OUT_DIGITS 12, EMIN -99, EMAX 99),
rounding RND_HALF_UP unless the row says otherwise. x is written as C e E; K is the
twelve-digit ``out_coef_o``; "shown" is how a display reads the result.

SCI
~~~

x is rounded to p significant digits; P = 1 and X is the adjusted exponent of the rounded
value. A carry out of the rounding (9.995 to 10.0) renormalises: K becomes 1 followed by
zeros and X grows by one.

=============== === =============== === === ======== ========================
x               p   K               P   X   flags    shown
=============== === =============== === === ======== ========================
123456 e0       3   123000000000    1   5   inexact  ``1.23 E5``
9995 e-3        3   100000000000    1   1   inexact  ``1.00 E1``
5 e0            3   500000000000    1   0            ``5.00 E0``
5 e0            0   500000000000    1   0            ``5. E0`` (p clamped to 1)
7 e0            20  700000000000    1   0            ``7.00000000000 E0`` (12)
=============== === =============== === === ======== ========================

ENG
~~~

x is rounded to p significant digits exactly as in SCI; then X is the adjusted exponent
rounded down to a multiple of three and P = 1, 2 or 3. When P > p the integer digits
after the p-th are zeros (12345 to one digit is 10 E3).

=============== === ========== ============== === === ======== ================
x               p   mode       K              P   X   flags    shown
=============== === ========== ============== === === ======== ================
12345 e0        4   HALF_UP    123500000000   2   3   inexact  ``12.35 E3``
123 e-6         3   HALF_UP    123000000000   3   -6           ``123. E-6``
99996 e-2       4   HALF_UP    100000000000   1   3   inexact  ``1.000 E3``
12345 e0        1   HALF_UP    100000000000   2   3   inexact  ``10. E3``
-47 e-3         2   HALF_EVEN  470000000000   2   -3           ``-47. E-3``
5 e-1           1   HALF_UP    500000000000   3   -3           ``500. E-3``
=============== === ========== ============== === === ======== ================

FIX
~~~

x is rounded to d decimals (to a multiple of 10^-d). The field has OUT_DIGITS - d integer
positions and d decimal positions; X = 0 and P is the number of integer digits, which is
zero or negative for a value under 1 (0.5 has P = 0, 0.05 has P = -1). A non-zero value
that rounds to zero gives the vanished result: zero with the inexact flag.

=================== === ========== ============== ===== === ============== ====================
x                   d   mode       K              P     X   flags          shown
=================== === ========== ============== ===== === ============== ====================
314159 e-5          2   HALF_UP    314000000000   1     0   inexact        ``3.14``
5 e-2               2   HALF_UP    500000000000   -1    0                  ``0.05``
99996 e-3           2   HALF_UP    100000000000   3     0   inexact        ``100.00``
4 e-3               2   HALF_UP    000000000000   1     0   zero, inexact  ``0.00``
4 e-3               2   CEILING    100000000000   -1    0   inexact        ``0.01``
-4 e-3              2   FLOOR      100000000000   -1    0   inexact        ``-0.01``
15 e-3              2   HALF_EVEN  200000000000   -1    0   inexact        ``0.02``
1 e-9               2   CEILING    100000000000   -1    0   inexact        ``0.01``
1234 e5             0   HALF_UP    123400000000   9     0                  ``123400000.``
1234567890125 e-1   0   HALF_EVEN  123456789012   12    0   inexact        ``123456789012.``
9999999999996 e-3   2   DOWN       999999999999   10    0   inexact        ``9999999999.99``
=================== === ========== ============== ===== === ============== ====================

FIX fallen back to SCI
~~~~~~~~~~~~~~~~~~~~~~

When the rounded value's integer part has more than OUT_DIGITS - d digits, the result is
SCI with p = OUT_DIGITS instead, rounded once from x in the requested mode (never from
the FIX-rounded value), and the fallback flag is set. The check uses the integer part
after rounding, so 9999999999.996 with d = 2 falls back (it rounds to 10000000000.00,
eleven integer digits for ten positions) while the same value rounded toward zero fits.

=================== === ========== ============== === === ==================
x                   d   mode       K              P   X   flags
=================== === ========== ============== === === ==================
12345678901 e0      2   HALF_UP    123456789010   1   10  fallback
9999999999996 e-3   2   HALF_UP    100000000000   1   10  fallback, inexact
123 e0              15  HALF_UP    123000000000   1   2   fallback (d = 11)
=================== === ========== ============== === === ==================

Rounding modes
--------------

The mode decides, from the digits discarded, whether the kept magnitude goes up by one in
its last kept place. r is the first discarded digit, "rest" says whether any later
discarded digit is non-zero, and odd says the last kept digit is odd (a FIX result with no
kept digit counts as even).

============ ============== ===================== ==========================================
code         ``rnd_e``      Python decimal        magnitude rounds up when
============ ============== ===================== ==========================================
0            RND_HALF_UP    ROUND_HALF_UP         r ≥ 5 (ties away from zero)
1            RND_HALF_EVEN  ROUND_HALF_EVEN       r > 5, or r = 5 and (rest or odd)
2            RND_DOWN       ROUND_DOWN            never (toward zero)
3            RND_CEILING    ROUND_CEILING         anything discarded and the sign positive
4            RND_FLOOR      ROUND_FLOOR           anything discarded and the sign negative
5 .. 7       as code 0      ROUND_HALF_UP         r ≥ 5
============ ============== ===================== ==========================================

The result is inexact exactly when anything discarded is non-zero. SCI with p = 1:

======= ======== ========= ====== ======== ======
x       HALF_UP  HALF_EVEN DOWN   CEILING  FLOOR
======= ======== ========= ====== ======== ======
2.5     3        2         2      3        2
-2.5    -3       -2        -2     -2       -3
3.5     4        4         3      4        3
2.51    3        3         2      3        2
======= ======== ========= ====== ======== ======

Flagged results
---------------

Checked in this order; the first that applies gives the result. e is the adjusted
exponent after rounding and after any fallback.

.. list-table::
   :header-rows: 1
   :widths: 13 27 9 14 6 9 22

   * - result
     - when
     - sign
     - K
     - P
     - X
     - flags
   * - invalid
     - a nibble of ``in_coef_i`` is 10 .. 15 (any digit, leading zeros included)
     - 0
     - 0
     - 1
     - 0
     - invalid only
   * - zero
     - C = 0
     - 0
     - 0
     - 1
     - 0
     - zero only
   * - vanished
     - FIX: x ≠ 0 rounds to 0
     - 0
     - 0
     - 1
     - 0
     - zero, inexact
   * - overflow
     - e > EMAX
     - S
     - OUT_DIGITS nines
     - 1
     - EMAX
     - overflow, inexact; fallback if FIX fell back
   * - underflow
     - e < EMIN (SCI, ENG)
     - 0
     - 0
     - 1
     - 0
     - underflow, inexact, zero
   * - fallback
     - FIX: integer part over OUT_DIGITS - d digits
     - S
     - SCI, p = OUT_DIGITS
     - 1
     - e
     - fallback; inexact if rounded
   * - normal
     - otherwise
     - S
     - per format
     - per format
     - per format
     - inexact if rounded

The tag always comes back. An invalid operand changes nothing else: the operands before
and after it flow as if it were any other. Every zero result is positive zero with P = 1
and X = 0, and the zero flag is set exactly when the result is the number zero (zero,
vanished, underflow). The range is checked after rounding, as Python decimal's context
checks Emax: 9.9996 E99 to four digits overflows, 9.9999 E-100 to three digits gives
1.00 E-99 and does not underflow.

============== ====== ============ =============== === ===== =========================
x              fmt p  mode         K               P   X     flags
============== ====== ============ =============== === ===== =========================
99996 e95      SCI 4  HALF_UP      999999999999    1   99    overflow, inexact
-5 e100        ENG 3  HALF_UP      999999999999    1   99    overflow, inexact (sign 1)
1234 e-103     SCI 3  HALF_UP      000000000000    1   0     underflow, inexact, zero
99999 e-104    SCI 3  HALF_UP      100000000000    1   -99   inexact
-99999 e-104   SCI 3  DOWN         000000000000    1   0     underflow, inexact, zero
-0 e50         SCI 3  HALF_UP      000000000000    1   0     zero (sign 0)
1A e0          SCI 3  HALF_UP      000000000000    1   0     invalid
============== ====== ============ =============== === ===== =========================

Reference computation with Python decimal
-----------------------------------------

Every result is computable with Python's ``decimal`` module. Let
x = ``Decimal((S, digits of C, E))``, R the mode's Python name, p and d the clamped
precision, and W = ``Context(prec=p, rounding=R, Emin=-10**9, Emax=10**9)``; the wide
Emin and Emax keep decimal's own range handling out of the way, the block's range check
follows.

.. list-table::
   :header-rows: 1
   :widths: 12 50 38

   * - format
     - rounded value
     - P and X
   * - SCI p
     - r = W.plus(x), e = r.adjusted()
     - P = 1, X = e
   * - ENG p
     - r = W.plus(x), e = r.adjusted()
     - P = e % 3 + 1, X = e - e % 3
   * - FIX d
     - q = x.quantize(Decimal(1).scaleb(-d), rounding=R), in a context of the same Emin
       and Emax and prec ≥ IN_DIGITS + 2^(EXP_W-1) + 16; q == 0 is the vanished result;
       e = q.adjusted()
     - if e + 1 ≤ OUT_DIGITS - d: P = e + 1, X = 0
   * - FIX fallback
     - otherwise: r = W.plus(x) with prec = OUT_DIGITS, e = r.adjusted()
     - P = 1, X = e

K is the digit tuple of r (or q) with trailing zeros removed, padded with zeros on the
right to OUT_DIGITS digits. inexact is r != x (q != x). Then, in the order of the flagged
results table (invalid and zero are decided from C first): e > EMAX gives the overflow
result, e < EMIN the underflow result. Where
Python differs: it keeps the sign of a zero (-0.00), rounds an overflow to Infinity or to
its largest value by mode and has subnormals; the block gives positive zero, the
saturated overflow result and flushes underflow to zero, as the table above says.

Units and interfaces
--------------------

One module per file under ``rtl/norm/``; ``rtl/norm/files.f`` lists them in compile
order. The five stage units hold the pipeline ranks and talk through the four stage
interfaces; each stage instantiates its combinational leaf units and reaches each one
through an interface of its own (the eight unit interfaces below). The top
``pundit_norm`` has flat ports, checks the parameters and instantiates the stages.

.. list-table::
   :header-rows: 1
   :widths: 18 27 55

   * - unit
     - file
     - job
   * - pundit_norm
     - rtl/norm/pundit_norm.sv
     - top: flat ports, parameter checks, the four interfaces, the five stages
   * - pnorm_input
     - rtl/norm/pnorm_input.sv
     - rank 1 and the input skid entry; ``in_ready_o``
   * - pnorm_stage_a
     - rtl/norm/pnorm_stage_a.sv
     - BCD check, zero test, leading-zero count, format and mode decode; rank 2
   * - pnorm_stage_b
     - rtl/norm/pnorm_stage_b.sv
     - digit shift, rounding position, exponent before rounding; rank 3
   * - pnorm_stage_c
     - rtl/norm/pnorm_stage_c.sv
     - round digit and sticky select, rounding decision, increment; rank 4
   * - pnorm_stage_d
     - rtl/norm/pnorm_stage_d.sv
     - renormalise, exponent adjust, ENG and FIX placement, fallback, range, result
       select; rank 5, which drives the out_* ports
   * - pnorm_lzc
     - rtl/norm/pnorm_lzc.sv
     - leaf: leading-zero digit count, a tree
   * - pnorm_shift
     - rtl/norm/pnorm_shift.sv
     - leaf: digit barrel shifter in log2 stages, round digit, sticky
   * - pnorm_plan
     - rtl/norm/pnorm_plan.sv
     - leaf: precision clamp, kept digit count, FIX fit before rounding, exponent
   * - pnorm_round
     - rtl/norm/pnorm_round.sv
     - leaf: round digit and sticky at the kept position, decision for five modes
   * - pnorm_incr
     - rtl/norm/pnorm_incr.sv
     - leaf: BCD incrementer, carry of a run of nines from a prefix tree
   * - pnorm_renorm
     - rtl/norm/pnorm_renorm.sv
     - leaf: one-digit shift and exponent plus one on a carry out
   * - pnorm_format
     - rtl/norm/pnorm_format.sv
     - leaf: late fallback, P and X for SCI, ENG and FIX
   * - pnorm_range
     - rtl/norm/pnorm_range.sv
     - leaf: EMIN and EMAX checks
   * - pnorm_op_if, pnorm_lz_if, pnorm_sh_if, pnorm_rnd_if
     - rtl/norm/pnorm_op_if.sv, ``_lz_if``, ``_sh_if``, ``_rnd_if``
     - stage interfaces: rank 1 to stage A, A to B, B to C, C to D
   * - pnorm_lzc_if
     - rtl/norm/pnorm_lzc_if.sv
     - unit interface: stage A to pnorm_lzc
   * - pnorm_shift_if, pnorm_plan_if
     - rtl/norm/pnorm_shift_if.sv, ``_plan_if``
     - unit interfaces: stage B to pnorm_shift and to pnorm_plan
   * - pnorm_round_if, pnorm_incr_if
     - rtl/norm/pnorm_round_if.sv, ``_incr_if``
     - unit interfaces: stage C to pnorm_round and to pnorm_incr
   * - pnorm_renorm_if, pnorm_format_if, pnorm_range_if
     - rtl/norm/pnorm_renorm_if.sv, ``_format_if``, ``_range_if``
     - unit interfaces: stage D to pnorm_renorm, pnorm_format and pnorm_range

Stage interfaces
~~~~~~~~~~~~~~~~

Each interface has modports ``source`` (the rank that drives valid and the payload),
``sink`` (the next stage, which drives ready) and ``monitor`` (all inputs, for checkers).
Instances in ``pundit_norm`` are ``op_bus``, ``lz_bus``, ``sh_bus`` and ``rnd_bus``.
LZC_W = $clog2(IN_DIGITS + 1), KEEP_W = $clog2(OUT_DIGITS + 1), XEXP_W = EXP_W + 2 (the
guard bits hold E + IN_DIGITS, the rounding carry and E + d). Payload fields are
meaningful only with valid; when bad or zero is set, the fields after them in the
pipeline are don't-care and stage D ignores them.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - interface
     - signal
     - meaning
   * - pnorm_op_if
     - valid, ready
     - rank 1 holds an operand; stage A's rank can take it
   * -
     - sign, coef[4*IN_DIGITS-1:0], exp[EXP_W-1:0], fmt_code[1:0], prec[4:0],
       rnd_code[2:0], tag[TAG_W-1:0]
     - the input fields as accepted
   * - pnorm_lz_if
     - valid, ready
     - rank 2 holds an operand; stage B's rank can take it
   * -
     - sign, coef, exp, prec, tag
     - passed on
   * -
     - fmt (``fmt_e``), rnd (``rnd_e``)
     - decoded: format code 3 gives FMT_SCI, mode codes 5 .. 7 RND_HALF_UP
   * -
     - bad
     - a nibble of coef is over 9
   * -
     - zero
     - every digit of coef is 0
   * -
     - lzc[LZC_W-1:0]
     - zero digits above the most significant non-zero digit; IN_DIGITS when zero
   * - pnorm_sh_if
     - valid, ready
     - rank 3 holds an operand; stage C's rank can take it
   * -
     - sign, fmt, rnd, tag, bad, zero
     - passed on
   * -
     - window[4*OUT_DIGITS-1:0]
     - the OUT_DIGITS most significant digits of the normalized coefficient, leading
       digit on top
   * -
     - round_digit[3:0], sticky
     - the digit after the window, and whether any digit after that is non-zero
   * -
     - keep[KEEP_W-1:0]
     - how many window digits the result keeps, from the top: 0 .. OUT_DIGITS
   * -
     - below
     - FIX: the value is under a tenth of 10^-d (k < 0 below): its round digit is 0 and
       the rest non-zero
   * -
     - nofit
     - FIX: the integer part does not fit even before rounding
   * -
     - exp_adj[XEXP_W-1:0]
     - adjusted exponent before rounding, e0 (-d - 1 when below)
   * - pnorm_rnd_if
     - valid, ready
     - rank 4 holds an operand; stage D's rank can take it
   * -
     - sign, fmt, tag, bad, zero, nofit, exp_adj
     - passed on
   * -
     - digits[4*OUT_DIGITS-1:0]
     - the window after rounding: kept digits incremented or not, the others 0
   * -
     - carry
     - the increment carried out of the top kept digit (all kept digits were 9, or
       keep was 0 and the value rounded up)
   * -
     - inexact
     - something non-zero was discarded
   * -
     - vanished
     - keep was 0 and the value did not round up: the FIX value is zero
   * -
     - keep_full
     - keep was OUT_DIGITS

Unit ports
~~~~~~~~~~

Stage units take ``clk_i`` and ``rst_i``; leaves are combinational.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - unit
     - parameters; ports
   * - pundit_norm
     - IN_DIGITS, OUT_DIGITS, EXP_W, EMIN, EMAX, TAG_W; the ports above
   * - pnorm_input
     - IN_DIGITS, EXP_W, TAG_W; ``in_valid_i``, ``in_ready_o``, ``in_sign_i``,
       ``in_coef_i``, ``in_exp_i``, ``in_format_i``, ``in_prec_i``, ``in_round_i``,
       ``in_tag_i``, ``pnorm_op_if.source op_out``
   * - pnorm_stage_a
     - IN_DIGITS, EXP_W, TAG_W; ``pnorm_op_if.sink op_in``, ``pnorm_lz_if.source lz_out``
   * - pnorm_stage_b
     - IN_DIGITS, OUT_DIGITS, EXP_W, TAG_W; ``pnorm_lz_if.sink lz_in``,
       ``pnorm_sh_if.source sh_out``
   * - pnorm_stage_c
     - OUT_DIGITS, EXP_W, TAG_W; ``pnorm_sh_if.sink sh_in``, ``pnorm_rnd_if.source rnd_out``
   * - pnorm_stage_d
     - OUT_DIGITS, EXP_W, EMIN, EMAX, TAG_W; ``pnorm_rnd_if.sink rnd_in``, ``out_ready_i``,
       ``out_valid_o``, ``out_sign_o``, ``out_coef_o``, ``out_exp_o``, ``out_point_o``,
       ``out_tag_o``, ``out_flags_o``
   * - pnorm_lzc
     - DIGITS; ``pnorm_lzc_if.unit lzc``
   * - pnorm_shift
     - IN_DIGITS, OUT_DIGITS; ``pnorm_shift_if.unit shift``
   * - pnorm_plan
     - IN_DIGITS, OUT_DIGITS, EXP_W; ``pnorm_plan_if.unit plan``
   * - pnorm_round
     - OUT_DIGITS; ``pnorm_round_if.unit round``
   * - pnorm_incr
     - DIGITS; ``pnorm_incr_if.unit incr``
   * - pnorm_renorm
     - OUT_DIGITS, EXP_W; ``pnorm_renorm_if.unit renorm``
   * - pnorm_format
     - EXP_W; ``pnorm_format_if.unit format``
   * - pnorm_range
     - EXP_W, EMIN, EMAX; ``pnorm_range_if.unit range``

Unit interfaces
~~~~~~~~~~~~~~~

Each unit interface has modports ``stage`` (the stage that owns the unit: drives the
inputs, reads the results), ``unit`` (the leaf) and ``monitor`` (all inputs, for checkers
and unit testbenches). Its instance in the stage is named after the unit: ``lzc_bus`` in
stage A, ``shift_bus`` and ``plan_bus`` in stage B, ``round_bus`` and ``incr_bus`` in
stage C, ``renorm_bus``, ``format_bus`` and ``range_bus`` in stage D. Signals are listed
as to the unit, then from it.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - interface (parameters)
     - to the unit
     - from the unit
   * - pnorm_lzc_if (DIGITS)
     - coef[4*DIGITS-1:0]
     - count[$clog2(DIGITS+1)-1:0], zero
   * - pnorm_shift_if (IN_DIGITS, OUT_DIGITS)
     - coef[4*IN_DIGITS-1:0], amount[LZC_W-1:0]
     - window[4*OUT_DIGITS-1:0], round_digit[3:0], sticky
   * - pnorm_plan_if (IN_DIGITS, OUT_DIGITS, EXP_W)
     - exp[EXP_W-1:0], lzc[LZC_W-1:0], fmt, prec[4:0]
     - keep[KEEP_W-1:0], below, nofit, exp_adj[XEXP_W-1:0]
   * - pnorm_round_if (OUT_DIGITS)
     - window, round_digit, sticky, keep, below, sign, rnd
     - skip[OUT_DIGITS-1:0], round_up, inexact
   * - pnorm_incr_if (DIGITS)
     - digits[4*DIGITS-1:0], skip[DIGITS-1:0], inc
     - result[4*DIGITS-1:0], carry
   * - pnorm_renorm_if (OUT_DIGITS, EXP_W)
     - digits, carry, exp_adj[XEXP_W-1:0] (before rounding)
     - coef[4*OUT_DIGITS-1:0], exp_rounded[XEXP_W-1:0] (e after rounding)
   * - pnorm_format_if (EXP_W)
     - fmt, nofit, keep_full, carry, exp_adj[XEXP_W-1:0] (before rounding)
     - fallback, point[5:0] (P), exp_shown[EXP_W-1:0] (X, truncated to EXP_W bits)
   * - pnorm_range_if (EXP_W)
     - exp_rounded[XEXP_W-1:0] (e after rounding)
     - overflow, underflow

Datapath
--------

Stage A: check and count
~~~~~~~~~~~~~~~~~~~~~~~~

bad is the OR over all IN_DIGITS nibbles of bit 3 and (bit 2 or bit 1). ``pnorm_lzc``
marks each digit non-zero (OR of its four bits) and merges neighbours in a tree of
$clog2(IN_DIGITS) levels: a pair's count is the upper count when the upper half has a
non-zero digit, else the upper half's width plus the lower count, and a pair is zero when
both halves are. Widths that are not a power of two are padded below digit 0 with
non-zero digits, so an all-zero coefficient counts IN_DIGITS. No level depends on a
digit-by-digit chain.

Stage B: shift and plan
~~~~~~~~~~~~~~~~~~~~~~~

``pnorm_shift`` moves the coefficient up by lzc digits, so its leading digit is on top,
in LZC_W stages of 2:1 digit multiplexers (stage j moves by 2^j digits, zeros enter at
digit 0). Below the IN_DIGITS digits zeros extend it to at least OUT_DIGITS + 1 digits.
window is the top OUT_DIGITS digits, round_digit the next and sticky the OR of all the
rest; an amount of IN_DIGITS or more gives zeros. sticky may come from a mask of the
unshifted coefficient in parallel with the shift; either way it is one bit.

``pnorm_plan`` works in XEXP_W-bit two's complement. The value has n = IN_DIGITS - lzc
significant digits and adjusted exponent e0 = E + n - 1.

========= ======================================= ====== ===== ===== ===========
format    condition (k = e0 + 1 + d)              keep   below nofit exp_adj
========= ======================================= ====== ===== ===== ===========
SCI, ENG  always                                  p      0     0     e0
FIX       0 ≤ k ≤ OUT_DIGITS                      k      0     0     e0
FIX       k > OUT_DIGITS                          OUT    0     1     e0
FIX       k < 0                                   0      1     0     -d - 1
========= ======================================= ====== ===== ===== ===========

keep = OUT_DIGITS with nofit is the fallback's SCI rounding to OUT_DIGITS digits, which
the same datapath then does. k is E + IN_DIGITS - lzc + d: one carry-save layer and one
adder.

Stage C: round and increment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Window digits are numbered 0 (bottom) to OUT_DIGITS - 1 (top); the kept digits are the
top keep digits, and digit t = OUT_DIGITS - keep is the last kept place. ``pnorm_round``
forms skip[i] = (i < t), then:

============ ====================== ======================================== ============
case         round digit r          rest                                     odd
============ ====================== ======================================== ============
below        0                      1                                        0
keep = OUT   round_digit            sticky                                   digit 0 bit 0
keep < OUT   window digit t - 1     sticky, round_digit, digits below t - 1  digit t bit 0
                                    (any non-zero)                           (0 if keep 0)
============ ====================== ======================================== ============

inexact = (r ≠ 0) or rest, and round_up follows the rounding modes table with sign.
``pnorm_incr`` adds round_up in place t without a ripple: a skipped digit or a 9
propagates, p(i) = skip[i] or digit i = 9; the carry into digit i is
round_up AND p(0) AND ... AND p(i-1), every prefix AND from one parallel-prefix tree of
$clog2(OUT_DIGITS) levels (Kogge-Stone or Sklansky; the choice and its reason go into the
unit's header, as for the arithmetic unit's tree). A kept digit becomes digit + 1 when its
carry is set (9 becomes 0), skipped digits become 0, and carry is the prefix over all
digits. As in ``pcalc_alu``, both candidates of every digit exist before its carry, which
only drives a select. The prefix tree runs in parallel with the round-digit select, so
only the final AND with round_up is in series. vanished = (keep = 0) and not round_up;
keep_full = (keep = OUT_DIGITS).

Stage D: place, check, select
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``pnorm_renorm``: on carry, coef = {1, digits[top .. digit 1]} (all kept digits are 0, so
this is 1 followed by zeros) and e = exp_adj + 1; otherwise coef = digits and e = exp_adj.
That covers 9.99 to 10.0 and a FIX value of no kept digits rounding up to 10^-d.
``pnorm_format``: fallback = FIX and (nofit or (keep_full and carry)), the second term
being a FIX value whose rounding carried one digit past the field; presented as SCI when
fallback is set, and P, X from the format table. e mod 3 may come from e0 mod 3 in
parallel with the increment. ``pnorm_range``: overflow = e > EMAX, underflow = e < EMIN.
The stage then selects the result in the order of the flagged results table and loads
rank 5; X is truncated to EXP_W bits and P to six, both in range whenever they are used.

Pipeline
--------

Five ranks, four logic stages between them, all flops of one clock:

====== ================== ====================================================== ==========
rank   loaded by          holds                                                  planned
====== ================== ====================================================== ==========
1      pnorm_input        the input fields as offered (no logic on the input     ports only
                          ports but the enable)
2      pnorm_stage_a      decoded codes, bad, zero, lzc                          ~10 gates
3      pnorm_stage_b      window, round digit, sticky, keep, below, nofit, e0    ~16 gates
4      pnorm_stage_c      rounded digits, carry, inexact, vanished               ~16 gates
5      pnorm_stage_d      the out_* ports                                        ~18 gates
====== ================== ====================================================== ==========

"planned" is the intended logic depth at IN_DIGITS 32 and OUT_DIGITS 16 in simple gates,
not a timed figure; with a 32-bit binary add near 1.1 ns at the slow corner, each stage
is planned well under the 2.5 ns clock. Stage B is the widest: six multiplexer levels on
128 bits, with the shift amount buffered to 128 loads, beside the 12-bit exponent
arithmetic. The layout flow's slack is the figure that counts.

::

   edge         t     t+1    t+2    t+3    t+4    t+5
   operand k    R1    R2     R3     R4     R5 ──► out_valid_o, transferred at t+5 if out_ready_i
   operand k+1        R1     R2     R3     R4     R5
   operand k+2               R1     R2     R3     R4   ...

Latency: an operand accepted at edge t (``in_valid_i`` and ``in_ready_o`` both high) is
in rank 5, with ``out_valid_o`` high, from edge t + 4. With ``out_ready_i`` high it is
always 4 clocks; back-pressure only adds the clocks its rank waits.

Handshake
---------

A transfer happens at a rising edge with valid and ready both high, on either side.

* Input side. ``in_ready_o`` comes from a flop and does not depend on ``in_valid_i``. The
  block samples the in_* fields only at a transfer edge and assumes nothing else: a source
  may change or withdraw an operand it has not yet transferred.
* Output side. ``out_valid_o`` and every out_* field come from rank 5. Once
  ``out_valid_o`` is high it stays high, and every field stays unchanged, until the edge
  that transfers it. ``out_valid_o`` does not depend on ``out_ready_i``; a consumer may
  hold ``out_ready_i`` high, low, or raise it only after ``out_valid_o``.
* Order. Exactly one result per accepted operand, in acceptance order; nothing is lost,
  duplicated or reordered, invalid operands included.

Each rank r (2 .. 5) moves with its own ready: ready(r) = not valid(r) or ready(r + 1),
with ready(6) = ``out_ready_i``; at each edge valid(r) takes valid(r - 1) when ready(r),
and the payload loads on a transfer. So a held output stalls only the ranks behind it that
are full, and empty ranks fill (bubbles close up). The ready path is out_ready_i ->
rnd_bus.ready -> sh_bus.ready -> lz_bus.ready -> op_bus.ready -> the enables of rank 1 and
the skid entry and the D input of the ``in_ready_o`` flop: five AND-OR levels and the
enable fan-out. No path runs from an input port to an output port.

The skid entry makes ``in_ready_o`` a flop without losing throughput:

=================================== ============================================================
state at the edge                   action
=================================== ============================================================
ready(1) and the skid entry full    rank 1 takes the skid entry; the skid empties
ready(1) and the skid entry empty   rank 1 takes the input if transferred, else becomes empty
not ready(1), input transferred     the skid entry takes the input
every edge                          ``in_ready_o`` becomes "the skid entry will be empty"
=================================== ============================================================

ready(1) = not valid(1) or op_bus.ready. ``in_ready_o`` therefore falls only after an
edge that took an operand into the skid entry while rank 1 was held, and rises at the
edge at which rank 1 takes that operand from the skid entry. The block holds at most 6 operands (five ranks and the skid
entry).

* Full throughput: with ``out_ready_i`` high, ``in_ready_o`` stays high and one operand is
  accepted and one result leaves every clock.
* No bubble when ready returns: while the output is held, the pipeline fills; at the
  first edge with ``out_ready_i`` high every full rank moves, rank 1 taking the skid
  entry, so results leave on consecutive clocks from then on as long as operands keep
  coming. The source sees ``in_ready_o`` one clock later, which the skid entry covers.

::

   clock             1    2    3    4    5    6    7    8    9    10
   out_ready_i       1    1    0    0    0    1    1    1    1    1
   out_valid_o       1    1    1    1    1    1    1    1    1    1
   result taken      0    1    -    -    -    2    3    4    5    6
   in_ready_o        1    1    1    0    0    0    1    1    1    1
   operand taken     5    6    7    -    -    -    8    9    10   11
   skid entry        -    -    -    7    7    7    -    -    -    -

Signals are shown as they are during each clock; a transfer happens at the edge that
ends the clock. The pipeline is full and the source always offers an operand. Operand 7
arrives as the stall begins and waits in the skid entry; results 2 to 6 then leave on
consecutive clocks.

Reset
-----

``rst_i`` high at an edge empties the pipeline; whatever was in flight is dropped.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - state
     - after an edge with rst_i high
   * - valid of ranks 1 to 5, skid entry
     - 0
   * - in_ready_o
     - 0; it rises at the first edge with rst_i low, and the first operand can be
       accepted at the edge after that
   * - out_valid_o and every out_* field
     - 0 (rank 5 is reset in full, so every output is known out of reset)
   * - payload of ranks 1 to 4 and of the skid entry
     - not reset; never used without its valid

Nothing is presented as valid out of reset: ``out_valid_o`` first rises 4 clocks after
the first accepted operand.

Verification plan
-----------------

The reference model and the tests are written from this chapter by someone other than the
designer; expected values come from the model and from vector files checked against
Python's ``decimal`` as in the reference computation section, never from the RTL. The plan
has two parts: the events a user would expect the tests to reach, one cover point each, and
the rules that hold at every clock, as proofs and bound checkers (next section).

Every row below is a labelled ``cover property`` of
``tests/norm/checkers/pnorm_cover_points.sv``, with the row's label, bound into
``pundit_norm`` in every test build; ``make coverage-norm`` fails on a row that no test
reaches. "Reached by" names the tests of ``tests/norm/tb_norm.cpp`` in whose coverage data the
point was hit, at any of the five parameter sets (the run of the Coverage section below).

Formats and rounding modes
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each at stage C, for an operand neither invalid nor zero with something discarded (the mode
decides).

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - event
     - reached by
   * - ``fmt_sci_half_up``
     - SCI, RND_HALF_UP
     - vectors, all four random, invalid, reset, timing
   * - ``fmt_sci_half_even``
     - SCI, RND_HALF_EVEN
     - vectors, all four random, invalid, reset, timing
   * - ``fmt_sci_down``
     - SCI, RND_DOWN
     - vectors, all four random, invalid, reset, timing
   * - ``fmt_sci_ceiling``
     - SCI, RND_CEILING
     - vectors, all four random, invalid, reset, timing
   * - ``fmt_sci_floor``
     - SCI, RND_FLOOR
     - vectors, all four random, invalid, reset, timing
   * - ``fmt_eng_half_up``
     - ENG, RND_HALF_UP
     - vectors, all four random, invalid, reset, timing
   * - ``fmt_eng_half_even``
     - ENG, RND_HALF_EVEN
     - vectors, all four random, invalid, reset, timing
   * - ``fmt_eng_down``
     - ENG, RND_DOWN
     - vectors, all four random, invalid, reset, timing
   * - ``fmt_eng_ceiling``
     - ENG, RND_CEILING
     - vectors, all four random, invalid, reset, timing
   * - ``fmt_eng_floor``
     - ENG, RND_FLOOR
     - vectors, all four random, invalid, reset, timing
   * - ``fmt_fix_half_up``
     - FIX, RND_HALF_UP
     - vectors, all four random, invalid, reset, timing
   * - ``fmt_fix_half_even``
     - FIX, RND_HALF_EVEN
     - vectors, all four random, invalid, reset, timing
   * - ``fmt_fix_down``
     - FIX, RND_DOWN
     - vectors, all four random, invalid, reset, timing
   * - ``fmt_fix_ceiling``
     - FIX, RND_CEILING
     - vectors, all four random, invalid, reset, timing
   * - ``fmt_fix_floor``
     - FIX, RND_FLOOR
     - vectors, all four random, invalid, reset, timing

Codes, precision and coefficient
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - event
     - reached by
   * - ``code_format_reserved``
     - format code 3 accepted (acts as SCI)
     - vectors, all four random, invalid, reset, timing
   * - ``code_mode_reserved``
     - a mode code 5 .. 7 accepted (acts as RND_HALF_UP)
     - vectors, all four random, invalid, reset, timing
   * - ``prec_sig_zero``
     - SCI or ENG with precision 0 (clamped to 1)
     - vectors, all four random, invalid, reset, timing
   * - ``prec_sig_over``
     - SCI or ENG with precision over OUT_DIGITS (clamped)
     - vectors, all four random, invalid, reset, timing
   * - ``prec_fix_zero``
     - FIX with 0 decimals
     - vectors, all four random, invalid, reset, timing
   * - ``prec_fix_over``
     - FIX with more than OUT_DIGITS - 1 decimals (clamped)
     - vectors, all four random, invalid, reset, timing
   * - ``coef_every_digit``
     - a BCD coefficient with no leading zero (all IN_DIGITS significant)
     - vectors, all four random, invalid, reset, timing
   * - ``coef_one_digit``
     - a BCD coefficient with one significant digit, in digit 0
     - vectors, all four random, invalid, reset, timing

Rounding decisions
~~~~~~~~~~~~~~~~~~

At stage C, operand neither invalid nor zero; r is the first discarded digit.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - event
     - reached by
   * - ``rnd_half_up_tie``
     - RND_HALF_UP, r = 5 and nothing after it: rounds up
     - vectors, all four random, invalid, reset, timing
   * - ``rnd_half_even_tie_even``
     - RND_HALF_EVEN, r = 5, nothing after it, last kept digit even: stays
     - vectors, all four random, invalid, reset, timing
   * - ``rnd_half_even_tie_odd``
     - RND_HALF_EVEN, r = 5, nothing after it, last kept digit odd: rounds up
     - vectors, all four random, invalid, reset, timing
   * - ``rnd_half_even_tie_rest``
     - RND_HALF_EVEN, r = 5 with a non-zero digit after it, last digit even: rounds up
     - vectors, all four random, invalid, reset, timing
   * - ``rnd_down_above_half``
     - RND_DOWN with r over 5: stays
     - vectors, all four random, invalid, reset, timing
   * - ``rnd_ceiling_positive``
     - RND_CEILING, positive, inexact: rounds up
     - vectors, all four random, invalid, reset, timing
   * - ``rnd_ceiling_negative``
     - RND_CEILING, negative, inexact: stays
     - vectors, all four random, invalid, reset, timing
   * - ``rnd_floor_negative``
     - RND_FLOOR, negative, inexact: rounds up
     - vectors, all four random, invalid, reset, timing
   * - ``rnd_floor_positive``
     - RND_FLOOR, positive, inexact: stays
     - vectors, all four random, invalid, reset, timing
   * - ``rnd_rest_only``
     - r = 0 with a non-zero digit further out (inexact from the rest alone)
     - vectors, all four random, invalid, reset, timing
   * - ``rnd_tie_broken_past_window``
     - every window digit kept, r = 5 and the shifter's sticky set (a tie broken beyond the window)
     - vectors, all four random, invalid, reset, timing
   * - ``rnd_exact``
     - nothing non-zero discarded
     - vectors, all four random, invalid, reset, timing

FIX with no kept digit
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - event
     - reached by
   * - ``fix_below``
     - FIX value under a tenth of 10^-d (k < 0)
     - vectors, all four random, invalid, reset, timing
   * - ``fix_keep_zero``
     - FIX with k = 0: the first discarded digit is the value's leading digit
     - vectors, all four random, invalid, reset, timing
   * - ``fix_nothing_kept_rounds_up``
     - FIX with no kept digit that rounds up to 10^-d
     - vectors, all four random, invalid, reset, timing

Carries and renormalisation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - event
     - reached by
   * - ``carry_full_field``
     - a full field of nines rounded up: the increment carries out of all OUT_DIGITS digits
     - vectors, all four random, invalid, reset, timing
   * - ``carry_sci``
     - SCI carry out of the kept digits: K becomes 1 0 .. 0, X one higher
     - vectors, all four random, invalid, reset, timing
   * - ``carry_eng_next_group``
     - ENG carry from e mod 3 = 2: the next multiple of three, P = 1
     - vectors, all four random, invalid, reset, timing
   * - ``carry_eng_same_group``
     - ENG carry within the group: P one higher, X unchanged
     - vectors, all four random, invalid, reset, timing
   * - ``carry_fix_fits``
     - FIX carry that still fits the field (99.996 to 100.00)
     - vectors, all four random, invalid, reset, timing

Flagged results
~~~~~~~~~~~~~~~

As stage D loads them into rank 5.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - event
     - reached by
   * - ``res_invalid``
     - the invalid result
     - vectors, all four random, invalid, reset, timing
   * - ``res_zero``
     - the zero result
     - vectors, all four random, invalid, reset, timing
   * - ``res_zero_negative_input``
     - a zero coefficient with the sign set: positive zero
     - vectors, all four random, invalid, reset, timing
   * - ``res_vanished``
     - the vanished result (FIX, rounds to zero)
     - vectors, all four random, invalid, reset, timing
   * - ``res_overflow``
     - the overflow result without fallback
     - vectors, all four random, invalid, reset, timing
   * - ``res_overflow_negative``
     - the overflow result of a negative operand (sign kept)
     - vectors, all four random, invalid, reset, timing
   * - ``res_overflow_fallback``
     - the overflow result of a FIX operand that fell back
     - vectors, all four random, invalid, reset, timing
   * - ``res_underflow``
     - the underflow result
     - vectors, all four random, invalid, reset, timing
   * - ``res_fallback_before_rounding``
     - FIX fallen back because the integer part does not fit before rounding
     - vectors, all four random, invalid, reset, timing
   * - ``res_fallback_by_carry``
     - FIX fallen back because rounding carried past a full field
     - vectors, all four random, reset, timing
   * - ``res_exact``
     - a normal result with no flag
     - vectors, all four random, invalid, reset, timing
   * - ``res_inexact``
     - a normal result with inexact only
     - vectors, all four random, invalid, reset, timing
   * - ``res_negative``
     - a normal negative result
     - vectors, all four random, invalid, reset, timing

Exponent range
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - event
     - reached by
   * - ``exp_at_emax``
     - a normal result with e = EMAX
     - vectors, all four random, invalid, reset, timing
   * - ``exp_over_emax_by_carry``
     - overflow reached by the rounding carry (e0 = EMAX)
     - vectors, all four random, invalid, reset, timing
   * - ``exp_at_emin``
     - a normal result with e = EMIN, no carry
     - vectors, all four random, invalid, reset, timing
   * - ``exp_to_emin_by_carry``
     - EMIN reached by the rounding carry from EMIN - 1
     - vectors, all four random, invalid, reset, timing
   * - ``exp_under_emin``
     - underflow at e = EMIN - 1
     - vectors, all four random, invalid, reset, timing
   * - ``exp_input_lowest``
     - an operand accepted with the lowest input exponent, -2^(EXP_W-1)
     - vectors, all four random, invalid, reset, timing
   * - ``exp_input_highest``
     - an operand accepted with the highest input exponent, 2^(EXP_W-1) - 1
     - vectors, all four random, invalid, reset, timing

ENG and FIX placement
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - event
     - reached by
   * - ``eng_point_one``
     - a normal ENG result with P = 1
     - vectors, all four random, invalid, reset, timing
   * - ``eng_point_two``
     - a normal ENG result with P = 2
     - vectors, all four random, invalid, reset, timing
   * - ``eng_point_three``
     - a normal ENG result with P = 3
     - vectors, all four random, invalid, reset, timing
   * - ``eng_negative_exponent``
     - a normal ENG result with e < 0 and P > 1 (floor division of e)
     - vectors, all four random, invalid, reset, timing
   * - ``fix_under_one``
     - a normal FIX result under 1 (P at most 0)
     - vectors, all four random, invalid, reset, timing
   * - ``fix_field_full``
     - a normal FIX result that fills the field (k = OUT_DIGITS)
     - vectors, all four random, invalid, reset, timing

Bad input
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - event
     - reached by
   * - ``bad_lone_nibble``
     - a nibble of 10 .. 15 with every other digit zero (invalid before zero)
     - vectors, all four random, invalid, reset, timing
   * - ``bad_top_nibble``
     - a nibble of 10 .. 15 in the top digit
     - vectors, all four random, invalid, reset, timing
   * - ``bad_bottom_nibble``
     - a nibble of 10 .. 15 in digit 0
     - vectors, all four random, invalid, reset, timing

Handshake and back-pressure
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - event
     - reached by
   * - ``hs_in_and_out``
     - an operand accepted and a result taken at the same edge
     - vectors, all four random, invalid, reset, timing
   * - ``hs_result_held``
     - a result held by out_ready_i low for four clocks
     - random_garnet, random_onyx, invalid, reset, timing
   * - ``hs_ready_after_valid``
     - a sink that raises out_ready_i only after out_valid_o
     - random_garnet, random_onyx, random_topaz, invalid, reset
   * - ``hs_skid_fills``
     - an operand taken into the skid entry: in_ready_o falls at the next edge
     - random_garnet, random_onyx, random_topaz, invalid, reset, timing
   * - ``hs_block_full``
     - six operands inside (the skid entry full) with out_ready_i low
     - random_garnet, random_onyx, random_topaz, invalid, reset, timing
   * - ``hs_full_then_flow``
     - out_ready_i returns to a full block: results on consecutive clocks, in_ready_o back one clock later, as in the handshake diagram
     - random_garnet, random_onyx, random_topaz, invalid, reset, timing
   * - ``hs_bubble_closes``
     - rank 4 fills from rank 3 while rank 5 is held and rank 4 was empty
     - random_garnet, random_onyx, random_topaz, invalid, reset
   * - ``hs_offer_withdrawn``
     - an operand offered and not taken, then withdrawn
     - random_garnet, random_onyx, random_topaz, invalid, reset
   * - ``hs_offer_changed``
     - an operand offered and not taken, then replaced by another
     - random_topaz

Reset
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - event
     - reached by
   * - ``reset_in_flight``
     - reset with an operand in some rank
     - vectors, all four random, invalid, reset, timing
   * - ``reset_result_held``
     - reset while a result is held
     - vectors, random_quartz, reset, timing
   * - ``reset_three_edges``
     - reset held for exactly three edges
     - reset
   * - ``reset_offer``
     - an operand offered during reset
     - reset

Beyond the cover points, the plan holds these rules at every clock or for every input:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - group
     - what is checked, and where
   * - leaf units
     - pnorm_lzc, pnorm_shift, pnorm_round and pnorm_incr equal plain references written
       from the datapath section, for every input the chapter defines, at both ends of their
       parameter ranges (proofs; the same properties as concurrent assertions in every test
       build)
   * - stream rules
     - no operand lost, duplicated or reordered; in_ready_o and out_valid_o from flops,
       as the handshake section's ready equations give them; full throughput; capacity 6;
       results held until taken; latency 4 into an idle block and at full rate; every
       output zero after reset (proofs on the whole top, and their concurrent twins)
   * - results
     - every field and flag of every result against the vector files and the C++ model,
       in acceptance order, tag included; the invariants of the result and order checkers
       on every result presented
   * - targets
     - latency, throughput, capacity and the handshake diagram measured at the top level
       at every parameter set; lint and elab at the parameter corners; the layout at
       IN_DIGITS 32 / OUT_DIGITS 16 with no negative slack at 400 MHz; its netlist from X
       in Icarus

Verification
------------

Expected values come from two implementations written from this chapter, never from the
RTL: the vector generator ``tests/cases/gen_norm_vectors.py``, which computes every result
with Python's ``decimal`` (``Context.plus`` for SCI, ENG and the fallback, ``quantize`` for
FIX, in the five rounding modes) as in the reference computation section, and the C++
reference model ``tests/norm/norm_model.cpp``, which rounds the significant digits at their
places and applies the flagged results in their order. Neither shares the datapath's
structure (shift, window, sticky, prefix tree). The proofs' references in
``tests/norm/checkers/`` are loops over digits written from the datapath section.

::

   gen_norm_vectors.py ──► tests/cases/norm_<set>.txt ──┬──► model_selftest (C++ model)
     decimal, chapter examples                          ├──► Vpundit_norm <set>
                                                        └──► gls-norm (d32_16, netlist)
   norm_model.cpp ───────────► scoreboard ◄── random, non-BCD, reset, timing tests
   tests/norm/checkers/ ── checkers, proof twins, cover points: bound in every test build
   tests/norm/formal/*.sby ── SymbiYosys, abc pdr, on the RTL and the same references

==================== ======================================================================
target               what it runs
==================== ======================================================================
make test-norm       the vector check, the model against every vector file, and the five
                     parameter sets' test binaries with every checker, twin and cover point
make formal-norm     every task of ``tests/norm/formal/*.sby`` (abc pdr, unbounded)
make coverage-norm   the test binaries of test-norm rebuilt with line, branch and cover-point
                     instrumentation, run as test-norm runs them, judged per block
make mutants-norm    the 30 faults of ``tests/norm/mutants.tsv``, each in a copy of the tree
make gls-norm        the layout's synthesized netlist in Icarus (after make pnr-norm)
==================== ======================================================================

Parameter sets
~~~~~~~~~~~~~~

=========== ========= ========== ===== ===== ===== ================================
set         IN_DIGITS OUT_DIGITS EXP_W EMIN  EMAX  why
=========== ========= ========== ===== ===== ===== ================================
d24         24        12         10    -99   99    the defaults
d32_16      32        16         10    -99   99    the widest, the layout's set
d4_3        4         3          10    -99   99    the narrowest
d4_3_e6     4         3          6     -30   31    the narrowest exponent: EMIN and
                                                   EMAX next to the field's ends
d4_16       4         16         10    -99   99    fewer input than output digits
=========== ========= ========== ===== ===== ===== ================================

TAG_W is 8 in every set. Each set is one Verilator binary built with ``--assert`` and
``--x-initial unique``; every test makes its own model instance, seeded from the test's
named seed for ``+verilator+rand+reset+2``, and starts in reset. ``make test-norm`` runs
every test of each binary; ``+test=NAME`` (repeatable) runs only the named ones, as the
mutant table does.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - test
     - what it checks
   * - vectors_examples, vectors_<set>
     - the generator agrees with every worked example of this chapter (typed in with
       their K, P, X and flags); ``--check`` fails when a committed file differs from
       what the generator writes
   * - model_vectors
     - the C++ model against every line of every vector file, without the RTL
   * - vectors
     - the set's file through the block at full rate, every field and flag compared:
       ties after odd and even digits and with a sticky digit at every distance, in
       every mode and both signs; runs of nines at every kept count; FIX at k = -1, 0,
       OUT_DIGITS - 1, OUT_DIGITS and OUT_DIGITS + 1; EMIN, EMAX and one past, directly
       and by rounding; the extreme input exponents; zero with any exponent; every
       precision code in every format code; reserved codes; a non-BCD nibble in every
       position; the chapter's examples (d24)
   * - random_quartz, _garnet, _onyx, _topaz
     - 15,000 operands each against the model, weighted to the hard cases above, under
       four traffic patterns: full rate; random valid and ready; bursts of stall and
       flow; a sink that raises ready only after out_valid_o and a source that swaps
       the operand it offers before it is taken. Fields are random whenever
       in_valid_i is low
   * - invalid
     - each nibble value 10 .. 15 in each digit position, in a zero and in a random
       coefficient, each after a valid operand, under random traffic
   * - reset
     - 300 resets of one to three edges at random points of a random stream, most with
       results in flight or held
   * - timing
     - latency into an idle block and over a full-rate stream, results on consecutive
       clocks, capacity under back-pressure, no bubble when out_ready_i returns, and
       the ten-clock handshake diagram of this chapter row by row

In every test the bench also checks, every clock, in_ready_o and out_valid_o against a
cycle model of the five ranks and the skid entry (the ready equations of the handshake
section), every result against the scoreboard in acceptance order (tag included), every
out_* field unchanged while held, and every out_* field zero from reset to the first
result.

Bound checkers
~~~~~~~~~~~~~~

Every file of ``tests/norm/checkers/`` is compiled into every test build and into
``make lint-norm``. ``pnorm_checker_bind.sv`` binds three checkers to the top's ports,
``pnorm_formal_twins_bind.sv`` the proofs' concurrent twins (on the top's ports and on each
leaf unit's bus, on its stage's clock) and ``pnorm_cover_bind.sv`` the cover points.

======================= ===============================================================
checker                 properties
======================= ===============================================================
handshake               out_valid_o held and every out_* field stable until taken;
                        after a reset edge out_valid_o, in_ready_o and every field low;
                        in_ready_o low until an edge with rst_i low, then high exactly
                        when fewer than 6 operands are inside; at most 6 inside; no
                        result without an operand
result                  K is BCD; leading digit non-zero unless zero; zero flag exactly
                        when K = 0 (invalid aside); zero and invalid results positive
                        with P = 1 and X = 0; invalid alone; overflow and underflow
                        exclusive; overflow saturated with inexact; underflow with zero
                        and inexact; X within EMIN - 2 .. EMAX
order                   a shadow queue of tag, format and precision: the oldest tag
                        comes back first; SCI and fallback P = 1; ENG P in 1 .. 3 and X
                        a multiple of three; FIX X = 0; no non-zero digit past the
                        precision (p for SCI and ENG, P + d for FIX, OUT_DIGITS for the
                        fallback)
stream twins            the 13 stream properties below, with the proof's own shadow
                        (``pnorm_stream_shadow``); the tracker and the full-rate timer
                        take the first operand accepted while they are idle
leaf twins              the lzc, shift, round and incr properties below against the
                        proofs' own references, sampled on the stage's clock; the
                        proofs' assumptions (BCD digits, keep in range) are guards
======================= ===============================================================

Formal proofs
~~~~~~~~~~~~~

``make formal-norm`` runs every task of ``tests/norm/formal/*.sby`` with abc pdr (mode
prove, unbounded), one task per property and parameter set. Every input of each harness is
free; the stream harness starts in reset (its only assumption), so its proofs cover every
state reachable from reset. The references are shared with the twins.

.. list-table::
   :header-rows: 1
   :widths: 12 18 52 18

   * - file
     - harness
     - properties (one task each)
     - sets
   * - lzc.sby
     - pnorm_formal_lzc
     - count and zero equal a digit-by-digit count from the top (``pnorm_lzc_ref``); any
       nibble value, a nibble over 9 being a non-zero digit
     - DIGITS 32 and 4
   * - shift.sby
     - pnorm_formal_shift
     - window, round digit and sticky equal the digits that land there when the
       coefficient moves up by the amount (``pnorm_shift_ref``); every amount of LZC_W
       bits, IN_DIGITS and above included
     - IN/OUT 32/16 and 4/3
   * - round.sby
     - pnorm_formal_round
     - skip, round_up and inexact equal the stage C and rounding-mode tables read digit by
       digit (``pnorm_round_ref``), all eight mode codes; assumption: keep in
       0 .. OUT_DIGITS, its range in the sh_bus table
     - OUT_DIGITS 16 and 3
   * - incr.sby
     - pnorm_formal_incr
     - result and carry equal the increment written as a ripple from digit 0
       (``pnorm_incr_ref``), for every skip mask, not only the contiguous ones stage C
       makes; assumption: BCD digits, the only input the chapter defines (a non-BCD
       operand's fields are don't-care)
     - DIGITS 16 and 3
   * - stream.sby
     - pnorm_formal_stream
     - on the whole top, against ``pnorm_stream_shadow``: reset_outputs (after a reset
       edge every output zero); in_ready_model and out_valid_model (both equal, every
       clock, a flop of the handshake section's cycle model: no input reaches them in the
       same clock); in_ready_full_rate (an edge with out_ready_i high leaves in_ready_o
       high); capacity (at most 6 inside); result_has_operand; tag_order and
       tracked_invalid (a tracked operand, chosen by a free input, is the first result
       once the results ahead of it have left, with its own tag and its own invalid flag);
       tracked_leaves (it leaves by the sixth edge with out_ready_i high); out_valid_held
       and out_payload_held; latency_idle (into an idle block: nothing for 3 clocks, its
       result from the 4th edge); latency_full_rate (4 clocks with out_ready_i high)
     - IN/OUT 4/3 and 32/16 (tracked_invalid at 4/3 only)

Figures of the run: 45 tasks (lzc 4, shift 6, round 6, incr 4, stream 25), every one PASS;
the longest took 29 s of wall-clock time (``shift.sby`` d32_16_window, with four tasks at a
time). The proofs were also run on copies of the RTL with faults planted one at a time, of
the kinds they guard: a nibble bit or a digit ignored by the count, a wrong shift stage, a
sticky digit dropped, a 9 bumped to 1, the carry taken without the increment, a wrong skip
mask, ties to even rounding ties down, a one-digit BCD check, rank 5 ignoring out_ready_i,
in_ready_o held high or late, a rank's valid stuck, a stale tag, an unreset tag, rank 5
loading without a transfer. Every property failed for at least one of them (the stream
properties at 4 / 3, the leaf properties at both sets; shift's sticky is the constant 0 at
4 / 3, where no digit lies past the round digit).

Coverage
~~~~~~~~

``make coverage-norm`` rebuilds the five test binaries of ``make test-norm`` with
Verilator's ``--coverage-line --coverage-user``, runs ``make test-norm`` with them (the same
sources, parameter sets, seeds and runs), merges the data of every test and judges it with
``tests/coverage/cov_report.py`` over the files of ``rtl/norm/files.f``. Figures of that
run: lines 222/222 (100.0%), branches 60/60 (100.0%) of the twelve files with points, all
85 cover points of the plan hit, no point excluded.
``tests/norm/coverage_exclusions.txt`` lists the fifteen files with no point and why: the
package, the twelve interfaces, ``pnorm_range.sv`` (two continuous compares, which
Verilator gives no point; both flags are cover points of the plan) and the top level
(instances and parameter checks). Verilator counts statements in procedural blocks and the
arms of if, case and ?: only: the many continuous assignments of the leaf units have no
point of their own, which is why the leaf units are also proved.

Mutants
~~~~~~~

``tests/norm/mutants.tsv`` holds 30 one-line faults, deliberate test bugs applied only to a
copy of the tree: lines drawn once with ``shuf`` (seed ``pnorm-mutants-strata``, the
commands in the table's header) from the candidate lines of every unit, 15 in control
logic (the valid, ready and reset logic of the input rank and the four stages, the mode
decision, the fallback decision, the range flags) and 15 in the datapath (every leaf unit,
the input payload and the stages' payload). Each names the test that catches it, run from
a copy with ``+verilator+rand+reset+2`` and seed 2612 at the defaults: ``vectors`` for
the 19 value faults, ``random_garnet`` for 5 handshake faults and ``reset`` for 6 reset
values. ``make mutants-norm``: 30 of 30 killed, each by a test comparison (a result against
the vector file or the model); 25 of them also trip bound checker assertions in the same
run. None is waived or left to an equivalence proof.

Measured figures
~~~~~~~~~~~~~~~~

At every parameter set (``make test-norm``): latency 4 clocks for every operand with
out_ready_i high (from the accepting edge to the edge that raises out_valid_o), one
result per clock over a 2,000-operand stream, in_ready_o never low with out_ready_i high,
capacity 6 operands, no bubble when out_ready_i returns, and the handshake diagram
reproduced exactly. ``make formal-norm`` proves the latency into an idle block and at
full rate, full throughput and the capacity for every input sequence at IN_DIGITS
4 / OUT_DIGITS 3 and 32 / 16.

Limits
~~~~~~

* The tracked operand's invalid flag (``stream.sby``, tracked_invalid) is proved at
  IN_DIGITS 4 / OUT_DIGITS 3 only: at 32 / 16 abc pdr had not decided it after 13 minutes,
  so that task is not in the file. Its twin runs at every parameter set; every other stream
  property is proved at both sets.
* The stream proofs track one operand chosen by the solver, which covers every operand of
  every sequence; the twins track the first operand accepted while their tracker is idle.
* The proofs of the leaf units take their references from this chapter's datapath section;
  pnorm_plan, pnorm_renorm, pnorm_format and pnorm_range have no proof of their own and are
  covered by the vectors, the model and the checkers.
* Verilator's toggle and expression coverage are not measured.

Physical
--------

``make pnr-norm`` runs the stock OpenROAD flow scripts on ``flow/norm/config.mk`` and
``flow/norm/constraint.sdc`` in ``$(BUILD)/pnr-norm``, at IN_DIGITS 32 and OUT_DIGITS 16
(the widest count, shift and increment) and the other parameters at their defaults. It
runs outside the per-landing checks and, like pundit_calc's ``make pnr``, passes only on the
figures it reads from the finished run (setup and hold slack, router DRC count, unrouted
nets), not on the flow's exit status. One clock ``clk_i`` at 400 MHz (2500 ps); every other
port, ``rst_i`` included, has pundit_calc's port delays: a latest arrival (``-max``) of
500 ps, a fifth of the period; an earliest arrival (``-min``) of 0 ps at the inputs, as the
partner's flop in the same clock may change right after the edge, and of -30 ps at the
outputs, which must hold 30 ps past the edge for the receiving flop's hold (the platform's
DFFHQNx1 needs up to about 30 ps at the fast corner). Setup is checked at the slow corner
(WC) and hold at the fast corner (BC).
The core is square and sized for 40 % cell utilisation, with a placement density of
0.55; there is no macro and no timing exception.

Figures of ``make pnr-norm`` under these constraints, the port ``-min`` delays included,
on the version 1.0 RTL (its finish report ``6_finish.rpt``, stage metrics and logs). Its
verdict line: ``setup WC +1182.6 ps, hold BC +14.5 ps, DRC 0, unrouted nets 0 of 6685,
cells 5494 synthesized, 6949 laid out``, then ``PASS pnr-norm``. Each worst slack is the
worst over both corners; the corner named is that of its worst path.

================================ =============================================
figure                           result
================================ =============================================
setup, WC, worst slack           +1182.6 ps, TNS 0 (minimum period 1317.4 ps,
                                 759 MHz): out_ready_i (500 ps input delay)
                                 through four hold buffers and its input
                                 buffer, the ready chain of the five ranks
                                 and the buffer tree of the skid entry's load
                                 enable to its flops (``u_input.skid_q[113]``)
setup, WC, register to register  +1377.0 ps: rank 2's leading-zero count
                                 (``u_stage_a.lz_out.lzc[1]``) through the
                                 plan's FIX digit count to rank 3's keep
                                 (``u_stage_b.sh_out.keep[3]``)
hold, BC, worst slack            +14.5 ps, TNS 0: in_valid_i (0 ps earliest
                                 arrival) through its input buffer and five
                                 hold buffers to the skid entry
                                 (``u_input.skid_q[109]``)
hold, BC, register to register   +49.6 ps: the load-enable loop of one of
                                 rank 2's flops (``u_stage_a.lz_out.rnd[2]``
                                 to itself)
hold buffers                     1118, inserted by the hold repair after
                                 clock-tree synthesis (364 endpoints); none
                                 after global route
standard cells                   5494 synthesized (716 um²); 6949 laid out
                                 (779 flops, 391 tap cells), 820 um²
die, core                        46.3 um square (2144 um²), 1779 um² core;
                                 46.1 % used
routing                          6685 nets, every one routed; 0 DRC
                                 violations after the last of 4 iterations,
                                 0 antenna violations
================================ =============================================

The worst hold path now starts at a port: an input may change at the edge (0 ps), while
the clock reaches the flops about 75 ps later at the fast corner, so the hold repair pads
the short input paths, and those buffers also lengthen out_ready_i's path at the slow
corner. The 1.0 release run of ``make pnr-norm``, before the port ``-min`` delays, gave
+1330 ps setup and +49.6 ps hold (its worst hold path the register-to-register one
above), with 5834 cells laid out. The slack leaves room: the deepest register-to-register
stage takes a little under half of the cycle at the slow corner.

``make gls-norm`` (also outside the per-landing checks; ``PNR_NORM_DIR`` names the run)
simulates that run's synthesized netlist (``1_2_yosys.v``) in Icarus on the platform's RVT
standard-cell models with ``flow/norm/pnorm_gls_tb.sv``: every flop starts unknown, reset is
held for four edges, every output is known and zero out of reset (in_ready_o low in the
first clock), and the 1626 vectors of ``tests/cases/norm_d32_16.txt`` (expected values from
Python's ``decimal``) stream through under full rate, then random valid and ready with
stalls; every result and tag is compared in order and in_ready_o and out_valid_o are
checked known every clock. Run by ``make gls-norm`` on the netlist of the run above (5494
cells): 1626 vectors in 2581 clocks, 0 mismatches, ``PASS gls-norm``.
