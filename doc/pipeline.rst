Sequencer pipeline
==================

Three stages, one instruction issued every clock while running, no stalls:

====== ===================================================================================
stage  work
====== ===================================================================================
F      the next-PC select drives the program store address; the RAM registers it
D      the RAM output is the instruction register: decode, register read of rd and rs
       (forwarded from X), BCD checks, fault detection, counter operation, branch
       resolution, return stack; the D instruction either issues into X or is dropped
X      ALU, register write back (two ports), flags, sign nibble, X digit, DC_INC_NN,
       KEY take, display write
====== ===================================================================================

::

   clock      1        2        3        4
   instr k    D        X        (done)
   instr k+1  F->      D        X
   instr k+2           F->      D        X

Branches resolve in D and choose the address fetched at the end of that clock, so the
instruction after a taken branch is its target with no bubble and no delay slot.

Forwarding and what an instruction sees
---------------------------------------

=============== ==========================================================================
state           how the D instruction sees the instruction in X
=============== ==========================================================================
registers       X's write data replaces the register-file value for rd and rs (either
                write port); forwarded values are never BCD-checked, as the sequencer only
                writes BCD
flags C, Z, N   X's flags when X updates flags, else the flag register
DC              updated at issue, except DC_INC_NN, which X commits from its own N; D sees
                DC plus one when X holds DC_INC_NN with N = 0
LC, stack, PC   updated at issue, so D always sees them current
key available   cleared by a KEY operation in X, as seen from D
X digit, sign   read and written in X only
=============== ==========================================================================

The designed critical path is ALU -> flag -> condition -> next-PC select -> RAM address.
Every next-PC candidate (PC + 1, PC, TARGET, stack top, entry) is ready early in the
clock; the forwarded flags, the DC digit of a forwarded rs and the LC/DC zero tests drive
only the final select.

Run control timing
------------------

Edge E1 is the edge at which the slave accepts a START, CONTINUE or STEP write. At E1 the
first instruction is fetched and RUNNING rises. The instruction fetched k-th (k = 0, 1,
...) is in D in clock k+1 and completes at edge E(k+3).

* A program that executes N instructions, the final HALT included, completes at E(N+2):
  RUNNING falls and DONE rises there, and ``irq_o`` (if enabled) rises one clock later. So
  ``irq_o`` rises N + 2 clocks after ``wb_ack_o`` of the START write. The top-level tests
  measure this count.
* STEP runs exactly one instruction (N = 1) and sets no cause unless that instruction
  halts, faults or traps; PC then holds the next instruction's address, branch taken or
  not.
* STOP accepted at edge Es: the instruction in X completes at Es, the one in D is dropped,
  RUNNING falls at Es, PC reads the dropped instruction's address, STOPPED is set. A taken
  HALT still in D is dropped like any other instruction. A STOP that meets a halt already
  under way (a taken HALT or the stepped instruction in X, a fault or trap in D) sets
  nothing more.
* A fault or taken trap found in D in clock k+1: the instruction in X completes at E(k+2),
  the faulting one is dropped, RUNNING falls at E(k+2), PC is the faulting instruction's
  address and its cause is set. Priority when several apply: BAD_OPCODE, INVALID,
  DIV_ZERO, STOPPED.
* Reset at any point (mid-divide included) leaves the sequencer halted with no cause set.

Faults
------

A fault is found in D, and the faulting instruction never reaches X: no register, flag, X
digit, counter, stack entry, key or display changes, and PC shows it. The instruction
before it completes normally.

=============== ==========================================================================
cause           found when
=============== ==========================================================================
BAD_OPCODE      undefined encoding; taken CALL with the stack full; taken RET with it empty
INVALID         a register operand read from the register file has a nibble over 9 within
                DIGITS; a used digit immediate is over 9
DIV_ZERO        a TRAP whose condition holds
=============== ==========================================================================

Operands are rd for ADD, SUB, CMP, ADDX, SUBX, SLD, SRD; rs for every operation in the
reads column of the data-operation table and for the counter operations DC_RS0, DC_RS1,
LCD_DCRS0 and LCDEC_DCRS1.
