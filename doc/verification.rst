Verification
============

All tests are C++ Verilator tests with assertions on (``--assert``), built from random
initial state (``--x-initial unique``) and run with ``+verilator+rand+reset+2`` and a
named seed. Bound checker modules (``tests/checkers/``) hold the assertions; they are
bound in test builds only. ``make test`` runs every test below; each prints ``PASS`` or
``FAIL`` with its name and measured figures.

Expected values come from the C++ reference models in ``tests/model/`` (arithmetic,
instruction-level sequencer, keypad and display timing) and from the vector files in
``tests/cases/``, which a short Python script generates and checks against Python's
``decimal`` module. The models are written from this specification, not from the RTL.

Arithmetic unit tests
---------------------

``make test-alu`` first runs ``tests/cases/gen_alu_vectors.py --check``, which regenerates
the vector files in memory and fails if the committed ones differ, then builds
``pcalc_alu`` with ``pcalc_alu_checker`` bound into it at DIGITS = 3, 12 and 16 and runs
``tests/alu/tb_alu.cpp`` on each. Each width prints one ``PASS alu DIGITS=W`` line with
its counts, or ``FAIL alu DIGITS=W`` with the first few mismatches.

=============== ===========================================================================
group           what it checks
=============== ===========================================================================
vectors         every line of ``alu_vectors_dW.txt`` against the unit, and against the C++
                model (``tests/model/alu_model.cpp``) the other groups rely on
random          20,000 operand sets per operation against the model; half the operands
                are drawn from digit pools rich in 0 and 9, which make long carry chains
directed        000 - 999, 999 + 001, 999 + 999, 100 - 200 (minus 100), 000 - 010, 0 - 0,
                0 + 0, NINES and TENS of 0, 1 and all nines, each against figures typed
                in from this specification as well as the model; equal operands (200
                values, positive zero: sign 0000, Z = 1, N = 0); every single-digit pair
                added and subtracted in every digit position; SHL and SHR with each
                digit in 0..9; ADDX, SUBX, NINES, TENS and PASS with each X digit
non-BCD         a nibble of 10..15 in each digit position of a, of b and of both, for
                every operation: a_bad_o and b_bad_o only, as the results are unspecified
exhaustive      DIGITS = 3 only: ADD and SUB over all 10^6 operand pairs (X and digit_in
                varied), formatted_o against the listings' 16-bit format computed in the
                test from integers, not through the model, plus C, Z and N
=============== ===========================================================================

Every check compares result_o, x_o, sign_o, formatted_o, C, Z, N, a_bad_o and b_bad_o.
The bound checker asserts, with deferred immediate assertions (``assert final``, which
Verilator checks on settled values): the result and x_o are BCD whenever a_i, b_i, x_i and
digit_in_i are; sign_o is 0000, 0001 or 1110; C and N are never both set; formatted_o is
{sign_o, result_o}; Z matches the result; a_bad_o and b_bad_o match the operands. Each
assertion has been seen to fire on a copy of the unit with a planted fault. The test stops
after 50 assertion failures.

Vector files ``tests/cases/alu_vectors_d{3,12,16}.txt`` hold about 2,300 vectors each:
directed corners (those above, and a carry made in each digit and carried through all
digits above it), then 250 random vectors per operation. Lines starting with ``#`` are
comments; each other line is::

   op a b x digit_in result x_out sign C Z N

op is the mnemonic (ADD, SUB, ADDX, SUBX, NINES, TENS, PASS, SHL, SHR); a, b and result are
D BCD digits, most significant first; x, digit_in, x_out and sign are one hex digit; C, Z
and N are 0 or 1. The script computes every value with Python integers and again with the
``decimal`` module, and refuses to write a file if the two disagree.

============================ ===============================================================
seed                         used for
============================ ===============================================================
``VECTOR_SEED_D3``           random vectors of the DIGITS = 3 file (``gen_alu_vectors.py``)
``VECTOR_SEED_D12``          random vectors of the DIGITS = 12 file
``VECTOR_SEED_D16``          random vectors of the DIGITS = 16 file
``kSeedRandomOperands``      random operands per operation (``tb_alu.cpp``)
``kSeedDirectedSamples``     equal-operand values and the samples of the shift, extension
                             and complement groups
``kSeedBadNibbleBackground`` the valid digits around each planted non-BCD nibble
``ALU_VERILATOR_SEED``       Verilator's ``+verilator+seed`` (``tests/alu/test.mk``)
============================ ===============================================================

Not covered here: the exhaustive check is ADD and SUB at DIGITS = 3 only; wider widths
and the other operations rely on the directed and random groups. digit_in values over 9,
and results for non-BCD operands or a non-BCD X, are unspecified and not compared. The
unit is combinational, so its one-clock timing at DIGITS = 16 is measured by the
sequencer and top-level tests, not here.
