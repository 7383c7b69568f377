Sequencer and execute internals
===============================

How ``pcalc_useq`` (F and D), ``pcalc_exec`` (operand read in D, X) and ``pcalc_regfile``
implement the pipeline of the sequencer pipeline section: where each piece of state lives,
when it changes, and how the next-PC and forwarding paths are built.

Where state lives
-----------------

================= ============= =================================================================
state             unit          updated
================= ============= =================================================================
RUNNING           useq          rises at the accepting edge E1; falls at the edge ending a run
                                (below)
D valid           useq          set at E1; after each issue, unless the issued instruction is a
                                taken HALT or the stepped one; cleared when the run ends
D PC              useq          loaded with the fetch address at E1 and at every issue; held
                                otherwise, so it is the PC the CSR shows while halted
X valid, X tags   useq          every edge: valid = issue; tags say whether X ends the run, is a
                                taken HALT, counts DC_INC_NN, is a KEY operation
LC                useq          at issue, from the D instruction's counter operation
DC                useq          at issue from the counter operation; when D does not issue, it
                                still takes X's DC_INC_NN increment
return stack      useq          at issue of a taken CALL (push) or RET (pop); four entries,
                                entry 0 the top; only the count is reset; START empties it
causes            useq          set at the edge a run ends, one per halt; W1C; START clears
X operands        exec          every edge from D (only X valid qualifies them)
C, Z, N           exec          at the end of X for every operation but NOP, DSPS, DSPD
sign nibble       exec          at the end of X for ADD, SUB, CMP, ADDX, SUBX
X digit           exec          at the end of X, per the X column of the operation table
R0..R7            regfile       port A (rd) and port B (rs of a double shift) at the end of X;
                                host port while halted
================= ============= =================================================================

Next-PC late select
-------------------

``fetch.addr`` is combinational and the RAM registers it, so the next-PC select is the
last logic before the store. Three candidates are ready from flops and the instruction
word alone; the late terms only choose among them.

================= ==========================================================================
candidate         value
================= ==========================================================================
sequential        PC + 1 while running; when halted, ENTRY on START and PC on STEP/CONTINUE
alternate         the stack top for RET, else TARGET
repeat            PC (the three-way branch's repeat)
================= ==========================================================================

::

   cond field ─► one-hot decode ─┐                       (early)
   flags seen, LC/DC zero after, ├─► cond_true ─► sel_alt, sel_repeat ─► 3:1 mux ─► fetch.addr
   key seen ─────────────────────┘                       (late)        ▲   ▲   ▲
                                        sequential ───────────────────┘   │   │
                                        alternate (TARGET / stack top) ───┘   │
                                        PC (repeat) ──────────────────────────┘

``sel_alt`` is a taken BR, CALL or RET, or a three-way branch with LC non-zero and the
condition false; ``sel_repeat`` is a three-way branch with LC non-zero and the condition
true; otherwise the sequential address. HALT and TRAP use the sequential address: whether
anything issues is decided separately, and a fetch that nothing issues for is ignored
because the D PC does not follow it. The store is enabled for the whole run.

The late inputs are the flags forwarded from the ALU in X, the LC and DC values after the
D instruction's counter operation (DC from a forwarded rs digit for DC_RS0/DC_RS1), and
the key-available bit masked by a KEY operation in X. The stack fault of a taken CALL or
RET and a taken TRAP also depend on the condition; they reach only the issue strobe and the
cause, not the address.

Issue and run control
---------------------

The D instruction issues when D is valid, it does not fault or trap, and no STOP is
accepted in the clock. A run ends at the edge at which any of these holds:

* X holds the run's last instruction (a taken HALT, or the stepped instruction): its
  effects complete at that edge, so a program of N instructions ends at E(N+2);
* the D instruction faults or traps (the X instruction completes; the D one is dropped);
* a STOP is accepted.

The D PC needs no separate update for a halt: at the edge a run ends it already holds the
faulting, dropped or following instruction's address, which is the PC of the
specification in every case. One cause is set per halt, by the specification's priority
(DONE never meets a fault: D is not valid behind a taken HALT). STOPPED needs a valid D instruction: a STOP in the last clock
of a step or of a taken HALT meets a halt already under way and sets nothing, while a STOP
in the clock a HALT is in D drops it and sets STOPPED.

Forwarding
----------

================ ==========================================================================
what D reads     source
================ ==========================================================================
rd, rs           X's write data on port A or port B when its index matches and it writes,
                 else the register file; the BCD check covers only the register-file value
C, Z, N          X's new flags when X updates flags, else the flag registers
DC               the DC register, plus one when X holds DC_INC_NN and X's N is 0
key available    the key register's bit, low when X holds a KEY operation
================ ==========================================================================

X's N, which DC_INC_NN tests, is the N flag as X leaves it: the ALU's for an operation
that updates flags, the flag register otherwise.

Operand capture and X operations
--------------------------------

Operand selection happens in D, so that between the X registers and the ALU there is only
the KEY code's mux on operand b. For a double shift the ALU shifts rd (captured as
operand b) and the second word is wiring on the captured rs.

========= =========== ==================== ================== ==============================
op        ALU op      operand b / digit in port B             X digit
========= =========== ==================== ================== ==============================
ADD, SUB  ADD, SUB    rs                   -                  unchanged
CMP       SUB         rs (no write)        -                  unchanged
ADDX      ADDX        rs                   -                  ALU top digit
SUBX      SUBX        rs                   -                  ALU top digit, unless negative
NINE, TEN NINES, TENS rs                   -                  unchanged
MOV, TST  PASS        rs                   -                  unchanged
LDI       PASS        IMM[3:0] in digit 0  -                  unchanged
CLR       PASS        0                    -                  0
SHLx      SHL         rs / 0, DC, X, IMM   -                  rs[D-1]
SHRx      SHR         rs / 0, DC, X, IMM   -                  rs[0]
SLD       SHL         rd / rs[D-1]         {rs[D-2:0], DC}    rd[D-1]
SRD       SHR         rd / X               {rd[0], rs[D-1:1]} 0
KEY       PASS        key code, two digits -                  unchanged
========= =========== ==================== ================== ==============================

A negative SUBX writes neither rd nor X but sets Z from the magnitude, N and the sign
1110, as CMP would. DSPD at DIGITS = 3 shows digit 3 as 0, since digits at or above DIGITS
read as 0.

Names the bound checkers use
----------------------------

The checkers in ``tests/checkers/`` read these internal signals of ``pcalc_useq`` by name,
so they are part of its interface to verification: ``x_valid`` (an instruction is in X),
``d_fault`` (the D instruction faults or takes a TRAP), ``stack_count`` (return-stack
entries), ``cond_true`` (the D instruction's condition) and ``lc_zero_after`` (LC is zero
after the D instruction's counter operation). The scan checkers read ``u_col_sync.q_o`` of
``pcalc_keypad``.
