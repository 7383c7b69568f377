Micro-instruction set
=====================

One 32-bit horizontal word per instruction, so one Wishbone word is one instruction. Each
word carries a data operation, a counter operation and a next-address operation, all of
which act in the same instruction. The machine is two-operand: ``rd`` is the destination
and the first source, ``rs`` the second source.

Format
------

::

    31     27 26  24 23  21 20   17 16  14 13   10 9  8 7             0
   +---------+------+------+-------+------+-------+----+---------------+
   |   OP    |  RD  |  RS  |  CNT  | NEXT | COND  | 00 |  IMM / TARGET |
   +---------+------+------+-------+------+-------+----+---------------+

IMM[7:0] is the branch or call target, and the loop-counter immediate; IMM[3:0] is the
digit immediate (LDI, SHLI, SHRI, CNT DC_IMM) and the blank mask of DSPS/DSPD. One field
serves all of these in an instruction that uses several.

An encoding is undefined, and halts with BAD_OPCODE, when OP is 25..31, CNT is 15, NEXT is
7, COND is 13..15, bits 9:8 are not 00, or a double shift (SLD, SRD) names the same
register as RD and RS. An instruction that uses a digit immediate over 9 halts with
INVALID, as does one that reads a register holding a nibble over 9 within DIGITS.

Notation: D = DIGITS; {X,r} is the D+1-digit number with X as its top digit; 9c() and
10c() are the 9's and 10's complements over D digits.

Data operations (OP)
--------------------

.. list-table::
   :header-rows: 1
   :widths: 5 8 40 8 10 20 12

   * - code
     - mnemonic
     - operation
     - reads
     - writes
     - flags C Z N; sign
     - X after
   * - 0
     - NOP
     - nothing
     - -
     - -
     - unchanged
     - unchanged
   * - 1
     - ADD
     - rd <- rd + rs
     - rd, rs
     - rd
     - C carry, Z, N=0; sign
     - unchanged
   * - 2
     - SUB
     - rd <- abs(rd - rs)
     - rd, rs
     - rd
     - C=0, Z, N; sign
     - unchanged
   * - 3
     - CMP
     - flags of rd - rs
     - rd, rs
     - -
     - as SUB; sign
     - unchanged
   * - 4
     - ADDX
     - {X,rd} <- {X,rd} + rs
     - rd, rs
     - rd, X
     - C out of X, Z, N=0; sign
     - top digit
   * - 5
     - SUBX
     - {X,rd} <- {X,rd} - rs, only when not negative
     - rd, rs
     - rd, X if N=0
     - C=0, Z, N; sign
     - top digit if written
   * - 6
     - NINE
     - rd <- 9c(rs)
     - rs
     - rd
     - C=0, Z, N=0
     - unchanged
   * - 7
     - TEN
     - rd <- 10c(rs) (10c(0) = 0)
     - rs
     - rd
     - C=0, Z, N=0
     - unchanged
   * - 8
     - MOV
     - rd <- rs
     - rs
     - rd
     - C=0, Z, N=0
     - unchanged
   * - 9
     - TST
     - flags of rs
     - rs
     - -
     - C=0, Z, N=0
     - unchanged
   * - 10
     - LDI
     - rd <- IMM[3:0] in digit 0, other digits 0
     - -
     - rd
     - C=0, Z, N=0
     - unchanged
   * - 11
     - CLR
     - rd <- 0, X <- 0
     - -
     - rd, X
     - C=0, Z=1, N=0
     - 0
   * - 12
     - SHL0
     - rd <- rs shifted left one digit, 0 in
     - rs
     - rd, X
     - C=0, Z, N=0
     - rs[D-1]
   * - 13
     - SHLD
     - same, DC in
     - rs
     - rd, X
     - C=0, Z, N=0
     - rs[D-1]
   * - 14
     - SHLX
     - same, X in
     - rs
     - rd, X
     - C=0, Z, N=0
     - rs[D-1]
   * - 15
     - SHLI
     - same, IMM[3:0] in
     - rs
     - rd, X
     - C=0, Z, N=0
     - rs[D-1]
   * - 16
     - SHR0
     - rd <- rs shifted right one digit, 0 in
     - rs
     - rd, X
     - C=0, Z, N=0
     - rs[0]
   * - 17
     - SHRD
     - same, DC in
     - rs
     - rd, X
     - C=0, Z, N=0
     - rs[0]
   * - 18
     - SHRX
     - same, X in
     - rs
     - rd, X
     - C=0, Z, N=0
     - rs[0]
   * - 19
     - SHRI
     - same, IMM[3:0] in
     - rs
     - rd, X
     - C=0, Z, N=0
     - rs[0]
   * - 20
     - SLD
     - {X,rd,rs} <- {rd,rs,DC}
     - rd, rs
     - rd, rs, X
     - C=0, Z of rd, N=0
     - rd[D-1]
   * - 21
     - SRD
     - {rd,rs} <- {X,rd,rs} shifted right one digit
     - rd, rs
     - rd, rs, X
     - C=0, Z of rd, N=0
     - 0
   * - 22
     - KEY
     - rd <- key code as decimal 0..15 (two digits); the key is taken
     - -
     - rd
     - C=0, Z, N=0
     - unchanged
   * - 23
     - DSPS
     - display <- {sign, rs[2], rs[1], rs[0]}; IMM[i] blanks digit i
     - rs
     - display
     - unchanged
     - unchanged
   * - 24
     - DSPD
     - display <- {rs[3], rs[2], rs[1], rs[0]}; IMM[i] blanks digit i
     - rs
     - display
     - unchanged
     - unchanged

Z is always "the D-digit value written to rd (or compared) is zero". The sign nibble
(0000, 0001 for an addition carry, 1110 for a negative result) is updated by ADD, SUB,
CMP, ADDX and SUBX only, and read by DSPS, so a SUB followed by DSPS shows the documents'
result format directly. DC, X and the sign as read by an operation are their values before
the operation. A KEY operation when no key is available writes the key register's code all
the same and takes nothing. START's accepting edge drops an unread key by itself (a key
accepted at that edge stays), so a program started by START finds only keys accepted from
that edge on and needs no KEY of its own to drop a stale one. A display digit's blank code
is 1111.

Counter operations (CNT)
------------------------

The loop counter LC is 8 bits; a decrement at 0 leaves 0. The digit counter DC is one BCD
digit and counts modulo 10 (9 + 1 = 0, 0 - 1 = 9).

==== ================ ======================================================================
code name             effect
==== ================ ======================================================================
0    NONE             -
1    LC_DIGITS        LC <- DIGITS
2    LC_DEC           LC <- LC - 1
3    LC_IMM           LC <- IMM[7:0]
4    DC_CLEAR         DC <- 0
5    DC_RS0           DC <- digit 0 of rs (as the instruction reads it)
6    DC_RS1           DC <- digit 1 of rs
7    DC_INC           DC <- DC + 1
8    DC_DEC           DC <- DC - 1
9    DC_INC_NN        DC <- DC + 1 when the N flag this instruction leaves is 0, else
                      unchanged (NOP, DSPS and DSPD leave N as it was)
10   DC_IMM           DC <- IMM[3:0]
11   LCD_DCCLR        LC <- DIGITS, DC <- 0
12   LCD_DCRS0        LC <- DIGITS, DC <- digit 0 of rs
13   LCDEC_DCCLR      LC <- LC - 1, DC <- 0
14   LCDEC_DCRS1      LC <- LC - 1, DC <- digit 1 of rs
==== ================ ======================================================================

A counter operation that reads rs makes rs an operand (it is checked for BCD).

Conditions (COND)
-----------------

==== ====== =====================================================================
code name   true when
==== ====== =====================================================================
0    ALWAYS always
1    C      C as the instruction sees it (the flags of the instruction before)
2    NC     not C
3    Z      Z
4    NZ     not Z
5    N      N
6    NN     not N
7    LCZ    LC is 0 after this instruction's own counter operation
8    LCNZ   LC is not 0 after it
9    DCZ    DC is 0 after this instruction's own counter operation
10   DCNZ   DC is not 0 after it
11   KEY    the key register holds an unread key
12   NKEY   it does not
==== ====== =====================================================================

"As the instruction sees it" means the state after every earlier instruction has
completed, whatever its position in the pipeline. An instruction with DC_INC_NN counts
for its own DCZ/DCNZ as unchanged. A KEY condition in the instruction right after a KEY
operation sees no key, even if a new key arrives in that clock; the new key shows one
instruction later.

Next-address operations (NEXT)
------------------------------

==== ===== ===========================================================================
code name  next PC
==== ===== ===========================================================================
0    CONT  PC + 1 (COND is not used)
1    BR    COND ? TARGET : PC + 1 (BR ALWAYS is a jump)
2    CALL  COND ? TARGET, pushing PC + 1 : PC + 1
3    RET   COND ? popped address : PC + 1
4    TW    three-way: LCZ ? PC + 1 : COND ? PC : TARGET
5    HALT  COND ? halt after this instruction, DONE : PC + 1
6    TRAP  COND ? halt with DIV_ZERO; this instruction does nothing : PC + 1
==== ===== ===========================================================================

PC + 1 wraps from 255 to 0. The return stack holds four addresses; a taken CALL with four
entries, or a taken RET with none, halts with BAD_OPCODE and does nothing. A HALT
instruction's data and counter operations complete; PC then reads the address after it. A
taken TRAP, like a fault, commits nothing and leaves PC at the trap instruction.

The three-way branch is the classic microprogram controller's loop test with an extra
repeat: it exits the loop when LC reaches 0, repeats the instruction while COND holds, and
otherwise goes to TARGET. The multiply's shift uses it to skip a zero multiplier digit
without a cycle of its own; the divide's subtraction uses it to repeat itself.

The multiply and divide programs and their cycle counts are in *Shipped micro-programs*.
