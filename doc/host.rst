Host interface
==============

Wishbone B4 classic slave, 32-bit data, byte addresses within a 4 KiB window
(``wb_adr_i[11:2]`` is the word address).

Address map
-----------

=============== =================================== =========================================
byte address    what                                access
=============== =================================== =========================================
0x000 - 0x3FC   program store, word n = instruction read/write only while halted; writes
                n                                   must select all four bytes
0x400 - 0x43C   register file: R\ *n* low word at   read any time; write only while halted;
                0x400 + 8n (digits 7..0), high word byte selects honoured
                at 0x404 + 8n (digits 15..8)
0x440 - 0x47C   reserved                            ERR
0x800           control/status word (CSR)           always
anything else   unmapped                            ERR
=============== =================================== =========================================

Within a register word digit *k* sits in bits 4k+3..4k. Digits at or above DIGITS read as
0 and writes to them are dropped. The host may write any nibble, a non-BCD one included;
the sequencer faults (INVALID) when an instruction reads it.

Transfer timing
---------------

A strobe is accepted at the first clock edge at which ``wb_cyc_i & wb_stb_i`` is high and
no response is pending. ACK or ERR is registered and high for exactly one clock after that
edge (one wait state); the transfer's effect (a write, a command) happens at the accepting
edge. A strobe still high after its response is the next transfer, so block cycles run at
one transfer per two clocks. Program-store reads are the one exception: the RAM returns
data the clock after the address, and ``wb_dat_o`` comes from a flop, so they answer one
clock later (two wait states), unless the master ends the cycle first (see `Cycle
abort`_). ERR always comes after one wait state, a refused program-store read included.

::

   clk          _|‾|_|‾|_|‾|_|‾|_|‾|_
   wb_stb_i     __|‾‾‾‾‾‾‾‾‾‾‾|_____     two back-to-back transfers
   wb_adr_i       < A0  >< A1  >
   wb_ack_o     ______|‾‾|__|‾‾|____
                    E1    E3            accepting edges

Cycle abort
-----------

A master may end a cycle at any clock by dropping ``wb_cyc_i``. The rule:

   ``wb_ack_o`` and ``wb_err_o`` are never high in a clock that follows an edge at
   which ``wb_cyc_i`` was low.

Sampled at the rising edge this is ``!wb_cyc_i |=> !(wb_ack_o | wb_err_o)``. Both outputs
are flops, so a response set at an edge stays high for that whole clock even if CYC falls
inside it; "high only while CYC is high" would need CYC gated onto the outputs. A classic
master that has dropped CYC ignores the bus, so the registered form is the one it needs.

=========================== ====================================================================
transfer                    when CYC is dropped before the response is sampled
=========================== ====================================================================
one wait state (ACK or ERR) the effect (write, command, W1C) happened at the accepting edge and
                            stands; the response is already in its flop and is high in the clock
                            after that edge whatever CYC does; the master ignores it
program-store read, ACK     accepted at E1, answered after E2: if ``wb_cyc_i`` is low at E2 the
after two wait states       read is cancelled: no ACK, no ERR, ``wb_dat_o`` not loaded from the
                            RAM, no other state change
=========================== ====================================================================

A cancelled read leaves no response pending, so a new cycle is accepted at the first edge
that sees ``wb_cyc_i & wb_stb_i`` again (E3 at the earliest).

::

   clk          _|‾|_|‾|_|‾|_|‾|_|‾|_
   wb_cyc_i     __|‾‾‾|_____________     program-store read, CYC dropped
   wb_stb_i     __|‾‾‾|_____________
   wb_ack_o     ____________________     cancelled: no ACK after E2
                    E1  E2

   wb_cyc_i     __|‾‾‾‾‾‾‾‾‾‾‾|_____     the same read, CYC held
   wb_ack_o     __________|‾‾‾|_____     ACK in the clock after E2
                    E1  E2  E3

ERR rules
---------

ERR answers, with no side effect (no write, no command, no W1C):

* any access to a reserved or unmapped address;
* a program-store write while the sequencer runs;
* a program-store read while the sequencer runs (the one-port RAM is fetching);
* a program-store write whose byte selects are not all set;
* a register-file write while the sequencer runs.

"Runs" means RUNNING is set in the clock the strobe is accepted. CSR reads and writes and
register-file reads are always answered with ACK. ERR reads return 0 on ``wb_dat_o``.

CSR (0x800)
-----------

===== ============ ====== =================================================================
bits  name         access meaning
===== ============ ====== =================================================================
7:0   PC / ENTRY   R / W  read: the address of the next instruction to execute (after a
                          fault or trap, the faulting instruction); write: entry address,
                          used only with START
8     START        W      run from ENTRY; clears DONE..STOPPED, empties the return stack and
                          drops the unread key (KEY_AVAIL 0; a key accepted at the same
                          edge stays)
9     CONTINUE     W      run from PC
10    STEP         W      execute one instruction at PC, then halt
11    STOP         W      halt at the next instruction boundary (sets STOPPED)
12    RUNNING      R      the sequencer is running
13    IRQ_EN       R/W    irq_o enable
15:14 -            R      0
16    DONE         R/W1C  a HALT instruction completed
17    INVALID      R/W1C  a non-BCD operand or immediate was found
18    DIV_ZERO     R/W1C  a TRAP was taken
19    BAD_OPCODE   R/W1C  undefined encoding, or return-stack overflow/underflow
20    STOPPED      R/W1C  STOP halted the sequencer
21    KEY_OVERRUN  R/W1C  a key was accepted while the previous one was still unread
23:22 -            R      0
24    C            R      committed carry flag
25    Z            R      committed zero flag
26    N            R      committed negative flag
27    KEY_AVAIL    R      the key register holds an unread key
31:28 KEY_CODE     R      the key register's code
===== ============ ====== =================================================================

A read while the sequencer runs returns the state of its accepting clock: the registers
and C, Z, N as the instructions completed before the accepting edge left them (one
completing at that edge is not seen), and PC the address of the instruction in D. A cause
that sets at the same edge as its write-one-to-clear stays set.

Commands and IRQ_EN sit in byte 1 and act only when ``wb_sel_i[1]`` is set; the W1C bits
sit in byte 2 and act only when ``wb_sel_i[2]`` is set; START takes ENTRY from data bits
7..0 whatever ``wb_sel_i[0]``. START, CONTINUE and STEP act only while halted, with
priority START, then STEP, then CONTINUE; STOP acts only while running. A START in the same
write as a W1C clear does both. ``irq_o`` is a flop: it is high from the clock after
RUNNING falls while IRQ_EN is set, and low from the clock after RUNNING rises or IRQ_EN is
cleared.
