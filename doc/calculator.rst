The calculator program
======================

The calculator program is the micro-program that makes pundit_calc work as the
calculator it replaces: it reads the keypad, does the arithmetic and drives the display,
with no host action between keys. The host loads the program image into the program
store once, writes its entry address and sets START; from then on the program runs until
a divide by zero or a reset. Its source ``ucode/calc.pcs`` and its image ``ucode/calc.hex``
(entry address 0), with the multiply and divide subroutines it calls linked in, are
described in chapter *Shipped micro-programs*.

The calculator behaves the same at every DIGITS from 3 to 16: numbers are the documents'
three-digit numbers, whatever the register width.

Keys
----

The keypad is the 4x4 matrix of the listings' keyboard scan circuit (section 5-4); the
key codes are the listings' code table. The ten digit keys carry their own value; the six
others are the operation keys.

=============== ======== ========= ==========================================
scan position   code     key       legend
=============== ======== ========= ==========================================
0, 1, 2         1, 2, 3  digit     1, 2, 3
4, 5, 6         4, 5, 6  digit     4, 5, 6
8, 9, 10        7, 8, 9  digit     7, 8, 9
13              0        digit     0
12              A        add       ``+``
14              B        subtract  ``-``
3               C        multiply  ``x``
7               D        divide    ``/``
11              E        equals    ``=``
15              F        clear     ``C``
=============== ======== ========= ==========================================

So the keypad reads, row 0 (``kp_row_o[0]`` low) at the top and column 0 on the left::

   +---+---+---+---+
   | 1 | 2 | 3 | x |
   +---+---+---+---+
   | 4 | 5 | 6 | / |
   +---+---+---+---+
   | 7 | 8 | 9 | = |
   +---+---+---+---+
   | + | 0 | - | C |
   +---+---+---+---+

Numbers and the display
-----------------------

A number is an integer from -999 to 999, held as a sign and a magnitude; zero is always
positive. The four-digit display shows it in the documents' three-digit format:

* digits 2..0 (digit 0 the rightmost) show the magnitude, with leading zeros blanked;
  zero shows a single ``0`` in digit 0;
* digit 3 shows the minus code (1110, segment g alone) when the number is negative, and
  is blank otherwise.

The **error pattern** is the minus code in digit 3 with digits 2..0 blank. No number is
shown that way (a minus sign is always followed by at least one digit), and it uses only
codes the display has.

=================== =================== ===================
value               digits 3 2 1 0      note
=================== =================== ===================
0                   ``_ _ _ 0``         ``_`` is a blank digit
7                   ``_ _ _ 7``
120                 ``_ 1 2 0``         inner zeros are shown
-4                  ``- _ _ 4``
-999                ``- 9 9 9``
error               ``- _ _ _``
=================== =================== ===================

State
-----

The program keeps an accumulator ACC, a second operand B (both signed numbers), a pending
operation OP (none, add, subtract, multiply or divide) and a mode:

=========== ==================================================================
mode        meaning
=========== ==================================================================
FIRST       typing the first operand into B (after START, clear or a new
            calculation); the display shows B
OP          an operation key was pressed and no digit since; the display
            shows ACC, and B holds a copy of ACC
SECOND      typing the second operand into B; the display shows B
RESULT      equals was pressed; the display shows ACC; OP and B are kept so
            that equals again repeats the operation
ERROR       a result did not fit; the display shows the error pattern
=========== ==================================================================

START and the clear key set ACC = 0, B = 0, OP = none, mode FIRST, and show ``0``. START
also discards the key register's unread key (one accepted while the program was not
running, or left unread when it stopped), so keys pressed at a halted calculator do
nothing. The discard is the key register's own, at START's accepting edge (chapter *Keypad,
display and scan tick*): a key accepted at an earlier edge is dropped; one accepted at that
same edge or at any later one is kept and processed like every key pressed while the
program runs.

Key rules
---------

In the table, *apply* means R = ACC OP B, computed exactly on the signed values; when R
fits (-999 <= R <= 999) ACC takes R (zero as positive zero) and the display shows ACC;
when it does not, the mode becomes ERROR and the display shows the error pattern. With OP
none, *apply* gives R = B.

=============== =========================================================================
key             effect, by mode
=============== =========================================================================
digit d         FIRST, SECOND: when B <= 99, B = 10 B + d (typing shifts in from the
                right); when B >= 100 the digit is ignored (a fourth significant digit
                is dropped; leading zeros do not count, so 0 0 7 shows 7).
                OP: B = d, mode SECOND.
                RESULT: B = d, OP = none, mode FIRST (a new calculation).
                ERROR: ignored.
``+ - x /``     FIRST: ACC = B, then as OP below.
                OP: OP = the key (a second operation key replaces the first).
                SECOND: apply (chained operations: ``2 x 3 x`` shows 6); unless it
                failed, OP = the key.
                RESULT: OP = the key (the result is the first operand).
                In every case that does not fail: B = ACC, mode OP.
                ERROR: ignored.
``=``           FIRST: ACC = B, mode RESULT (OP stays none).
                OP, SECOND: apply, mode RESULT (``5 + =`` gives 10, as B holds ACC).
                RESULT: apply again with the kept OP and B (``2 + 3 = =`` shows 5
                then 8; with OP none nothing changes).
                ERROR: ignored.
``C``           every mode, ERROR included: ACC = 0, B = 0, OP = none, mode FIRST,
                display ``0``.
=============== =========================================================================

Arithmetic
----------

* Add and subtract are exact on the signed values; a result beyond 999 in magnitude is an
  overflow (``999 + 1 =`` shows the error pattern, ``-999 - 1 =`` too).
* Multiply is exact; a product beyond 999 in magnitude is an overflow.
* Divide gives the quotient truncated toward zero and drops the remainder (``100 / 7 =``
  shows 14, ``-7 / 2 =`` shows -3, ``1 / 2 =`` shows 0). It cannot overflow.
* The sign of a product or quotient is negative when exactly one operand is negative and
  the result is not zero. ``0 - 0``, equal operands subtracted, and every zero result give
  positive zero.
* Divide by zero (B = 0 when a divide is applied): the display shows the error pattern,
  and then the sequencer halts with the DIV_ZERO cause, so the host sees why it stopped
  (``irq_o`` when IRQ_EN is set). The error pattern stays on the display; the keypad is
  not read until the host starts the program again (START clears the calculator and
  discards a key pressed meanwhile).

The multiply and divide are the shipped programs, called as subroutines (CALL and RET)
on the magnitudes; the calculator program handles the signs, the range checks and the
divide-by-zero check around them.

Timing
------

The program waits for a key with the sequencer's KEY condition, takes it with the KEY
operation, works out the new state and writes the display with one display operation.
Every key is processed in far less than the shortest time between two accepted keys (a
key needs 61 scan ticks pressed, at least 61 x 16 clocks at the smallest SCAN_DIV), so no
key is lost or taken twice, keys pressed while a divide runs included. The display
write shows from the next digit boundary (chapter *Keypad, display and scan tick*), so the new display is
complete on the tube at most four scan ticks after the write.

The top-level calculator test measures, for every accepted key, the clocks from the
``key_valid_o`` strobe to the first digit boundary from which every digit shows the new
display, and reports the worst case at each DIGITS.
