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

Top-level tests
---------------

``make test-top`` runs ``ucode/pcalc_asm.py --check`` (the committed micro-program
images match their sources), then builds ``pundit_calc`` at DIGITS = 3, 12 and 16 with
SCAN_DIV = 40 and every bound checker of ``tests/checkers/`` into one Verilator binary per
width, ``build/top/dW/Vpundit_calc``, from ``tests/top/*.cpp``, ``tests/model/*.cpp``,
``tests/random/*.cpp`` and ``tests/scan/top_*.cpp`` (a source with a ``main`` of its own
is left out). Each binary runs every registered test (``--test NAME`` runs one, ``--list``
names them) and prints ``PASS top.NAME DIGITS=W`` with its figures or ``FAIL top.NAME
DIGITS=W:`` with the first failures; a bound assertion that fires fails the test it fired
in. Tests run from the repository root, where the ``.hex`` images are found. A fourth
binary, ``build/top/scan3686_d12/Vpundit_calc``, is the same build at DIGITS = 12 and the
specification's default SCAN_DIV = 3686; it runs one test, ``calc_short_div3686`` (see
`Calculator tests`_), as every key there takes about 300,000 clocks.

The harness (``tests/top/harness.h``) gives each test a fresh Verilator context with
random initial state (``randReset(2)`` and the test's named seed), applies reset and
clocks the design. Each clock is a falling edge, a sample point, then the rising edge:
everything the harness drives changes at the falling edge, and ``cycles()`` at the sample
point is the number of the rising edge that produced the outputs seen there, so clock
counts read straight against the pipeline section.

The Wishbone bus-functional model inserts 0 to ``max_gap`` idle clocks before a transfer
(random, from the test's seed), holds CYC and STB until it samples the response, and keeps
STB high into the next transfer for block transfers. While idle it drives random address,
data, WE and SEL with CYC or STB (never both) randomly high. It fails the test on: ACK and
ERR together; a response with no strobe outstanding, during reset, or a second one for the
same strobe; a response after other than one wait state (two for an acknowledged
program-store read, one for every ERR); non-zero read data with ERR; no
response within eight clocks.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it checks
   * - ``every_data_operation``
     - each of the 25 operations on 10 operand pairs (0 and 0, 0 and all nines, all nines
       and 1, 1 and all nines, all nines twice, 100 and 200, three random pairs and one
       random value with itself), with X and DC set first; registers, PC, causes and flags
       after the operation, then X and DC exposed by SHRX and SHLD, against the sequencer
       model
   * - ``arithmetic_corner_cases``
     - 000 - 999, 999 + 001, 123 - 123, 100 - 200 and CMP 000 - 999, with typed-in results
       and flags; then SUB and CMP of 0, all nines, 1 and four random values (a named seed)
       each with itself: R1 = 0 (SUB) or kept (CMP), R2 kept, Z = 1, N = 0, C = 0
   * - ``every_counter_operation``
     - each counter operation from LC = 0, 1 and 6, LC and DC exposed
   * - ``every_branch_condition``
     - each condition taken and not taken, its flags from the instruction just before
       (forwarded) and from one NOP earlier; KEY and NKEY before and after a key held at
       position 0 is accepted; the KEY operation and the KEY condition after it. The runs
       after the key are CONTINUEs from the last halt (a branch back to 0 at the halted PC),
       as a START would drop the key
   * - ``dependent_chain_one_per_clock``
     - 27 instructions, the final HALT included; each of the 25 between the first and the
       HALT uses the one before it: its register, or, after CMP, TST and CLR, its flags
       through a conditional branch to the next address.
       The chain holds ADD, SUB, CMP, ADDX, SUBX, NINE, TEN, MOV, TST, LDI, CLR, SHL0, SHLD,
       SHLX, SHLI, SHR0, SHRD, SHRX, SHRI, SLD and SRD. irq_o rises N + 2 clocks after the
       START ACK, no more, at every width (DIGITS = 16 is the requirement's)
   * - ``taken_branches_no_bubble``
     - counter loop, flag loop, three-way repeat, CALL and RET: N + 2
   * - ``multiply_divide_programs``
     - ``mul.hex`` and ``div.hex`` on all-nines, one and 12 random operand pairs against
       integer arithmetic, and a zero divisor (DIV_ZERO, PC at the TRAP, registers
       unchanged); prints the worst cycle counts against 10*DIGITS+8 and 12*DIGITS+8
   * - ``ucode_conventions``
     - the multiply's and divide's calling conventions of chapter *Shipped micro-programs*,
       typed in from it: ``mul.hex`` and ``div.hex`` from entry 0 (DONE, 7 x 96 = 672,
       96 / 7 = 13, one return-stack entry); ``mul`` at address 2 of ``mul.hex`` and 88 of
       ``calc.hex``, ``div`` at 2 of ``div.hex`` and 92 of ``calc.hex``, each called by a
       caller of the test's own at 0xE0 with no entry and with three entries already in use:
       DONE, the results, A and the other scratch register unchanged, deepest stack 1 and 4
       (no overflow); with a zero divisor DIV_ZERO at PC 3 (``div.hex``) and 93
       (``calc.hex``) with every register unchanged. The depth is the sequencer's stack count
       as ``pcalc_stack_probe`` reports it (below)
   * - ``every_fault``
     - 24 faulting instructions: non-BCD nibble in rd, rs (digit 0 and top digit), a
       counter rs, the rs of a CALL and the rd of a RET; non-BCD LDI, SHLI and DC_IMM
       immediates; OP 25 and 31, CNT 15, NEXT 7, COND 13 and 15, bits 9:8, SLD/SRD rd = rs;
       RET on an empty stack; TRAP taken on NZ and on Z; undefined beating non-BCD. Before
       each fault a CALL (none for the empty-stack RET) leaves one stack entry, LC = 3,
       DC = 5, X = 6, and the instruction just before the fault leaves C = 1 and Z = 1
       (ADD of all nines and 1) or N = 1 (CMP 1 - all nines), which the faulting
       instruction's own flags would change wherever it sets flags. A reference run with a HALT in the faulting
       slot gives the registers and flags the fault must leave; after the fault they are
       compared with it, PC is the faulting address and its cause is set. The fault's word
       then becomes a CALL of a probe that writes X, DC and LC into registers (SHRX, SHLD
       and a counted LC loop) and checks them against the typed-in values; the fixed
       instruction runs, a RET must return to the pre-fault entry, and a RET after a jump
       elsewhere must find the stack empty on its one and only pass. A fifth CALL with four entries faults with the N of the CMP before
       it kept; four RETs then return in order and a fifth underflows. Every run is also
       compared with the sequencer model
   * - ``wishbone_err_cases``
     - first sets every cause, KEY_OVERRUN (two presses of key position 0, the first
       unread) and IRQ_EN. Then, halted: reserved 0x440-0x47C and unmapped addresses
       refuse reads and writes, each write sent with START alone and with every command,
       every W1C bit and IRQ_EN set and clear (``0x003F2FA5``, ``0x003F0F5A``); program-store
       writes with partial selects are refused; the whole CSR, every register, irq_o and
       the program word are unchanged. Running a one-word loop: program-store read and
       write, a read of a word the loop never fetches (it holds a TRAP), register-file
       write and the refused addresses with the same words are refused, a register-file
       read is acknowledged; the sequencer still runs with PC 0, no cause, KEY_AVAIL
       cleared by START and KEY_OVERRUN, the key's code and IRQ_EN kept, and the loop
       counter keeps advancing. After STOP: the whole CSR typed in, registers, program
       words and the TRAP word unchanged
   * - ``csr_fields_w1c_irq``
     - reset value, flags, W1C with and without sel[2], IRQ_EN and irq_o one clock after
       the accepting edge, START with a W1C, STOPPED
   * - ``csr_command_rules``
     - while running, START (to a TRAP), STEP, CONTINUE and all three together are
       ignored; STOP while halted sets nothing and does not stop the next run; START wins
       over STEP, CONTINUE and STOP, and STEP over CONTINUE, in one write; START with
       sel 0x2 takes ENTRY from data bits 7..0; with sel 0x1, 0x4, 0x5, 0x8 or 0xD (bit 1
       clear) no command or IRQ_EN acts. Against the model and typed-in PCs and counts
   * - ``regfile_host_port``
     - every word with each of the 16 byte-select patterns, digits at or above DIGITS read
       0, block writes and reads
   * - ``pstore_read_any_select``
     - with a pin-level master of its own: two neighbouring program-store words (a pattern
       and its complement) read alternately with nine select patterns, sel 0 included:
       ACK, the whole word and two wait states every time
   * - ``step_stop_continue``
     - STEP through a program with taken branches, CALL and RET against the model; STOP,
       CONTINUE and STOP while halted
   * - ``reset_mid_program``
     - for the multiply and the divide and reset pulses of 1 and 5 clocks: PC read while
       running is inside the loop, then reset: halted, no cause, PC 0, irq_o low, program
       store intact; a rerun of 7 and 96 then matches the model in every register and the
       typed-in results (product 672 in Q and 0 in P; quotient 13 in Q and remainder 5 in R)
   * - ``random_initial_states``
     - six seeds: reset value of the CSR and a program against the model

In the tests above every bus transfer's ACK or ERR is checked against the host section.
Seeds: ``SEED_AMBER``, ``SEED_BASALT``, ``SEED_CEDAR``, ``SEED_DUNE``, ``SEED_EMBER`` and
``SEED_FJORD`` (``harness.h``) seed initial state and idle gaps; operand seeds are named
constants in each test file (``FAULT_OPERAND_SEED``, ``RUNCTL_OPERAND_SEED`` and the two
derived from it, ``RESET_OPERAND_SEED`` and ``INITIAL_STATE_OPERAND_SEED``,
``OPS_OPERAND_SEED`` and ``COUNTER_OPERAND_SEED``, ``EQUAL_OPERAND_SEED``,
``TIMING_OPERAND_SEED``, ``UCODE_OPERAND_SEED``).

The micro-programs the tests run (``ucode/mul.hex``, ``ucode/div.hex``, ``ucode/calc.hex``)
are the shipped ones; their source form, assembler and calling conventions are in chapter
*Shipped micro-programs*. The random-program tests build their own programs with ``encode()``.

Bound checkers (``tests/checkers/pcalc_top_bind.sv`` binds them into ``pundit_calc``):

===================== ======================================================================
checker               assertions
===================== ======================================================================
pcalc_wb_checker      ACK and ERR exclusive; a response only for an accepted strobe; a
                      response within one wait state, two for a program-store read; an
                      acknowledged program-store read after exactly two; ERR reads return 0
pcalc_useq_checker    no issue while halted; no issue when D faults; no register write in
                      the clock after a fault; a fault while running halts; X holds only an
                      issued instruction; return-stack count at most 4
pcalc_regfile_checker host writes only while halted and never with a sequencer write; the
                      two sequencer write ports never name the same register
===================== ======================================================================

Each assertion was seen to fire on a build whose bind file fed its checker a planted
fault (for example ACK also driven onto ERR, RUNNING tied low, the stack count tied to 5).
Those builds were throwaway copies outside the repository; nothing here repeats them.

Likewise, once and outside the repository, each of these one-line RTL faults was planted
in a throwaway copy and the named test, at DIGITS = 12, was seen to fail: LC and DC
updated on a fault (``every_fault``), the stack count raised by a faulting CALL
(``every_fault``), commands acted on without ``wb_sel_i[1]``, STEP winning over START,
START, STEP and CONTINUE acted on while running (``csr_command_rules``), and a refused
program-store read driving the RAM address (``wishbone_err_cases``).

Not covered here: the sign nibble and the display through DSPS/DSPD are checked only
through the sequencer model's register and flag state, not at the display pins (the scan
tests own the display capture), so that a fault leaves the sign unchanged is not checked
at the top level; the stack entries below the top one are seen only through the RETs that
pop them. (The W1C clear of KEY_OVERRUN at the top level is exercised by
``wishbone_cycle_abort``, below.)

Cycle abort
-----------

The rule of the host section (no ACK or ERR in a clock after an edge with ``wb_cyc_i``
low; a program-store read whose CYC is low at E2 is cancelled) is checked in four places.
The bus-functional model fails any response it samples in a clock after an edge at which
it drove CYC low, in every test. ``Harness::abort_transfer`` drives one request, holds CYC
and STB at the accepting edge E1 and at 0, 1 or 2 more edges, then drops CYC (STB dropped
too, or kept high at that edge), and returns the responses seen while CYC was high. The
bound checker ``pcalc_wb_checker`` asserts ``!wb_cyc_i |=> !(wb_ack_o | wb_err_o)`` and,
for a cancelled program-store read, ``$stable(wb_dat_o)`` in the next clock; its model of
open transfers closes one when CYC falls before the response. The formal master may now
drop CYC at any clock (with CYC high it still holds STB, ADR, WE, SEL and write DAT until
the response); the five existing Wishbone properties hold unchanged against it, with the
same cancel in their model, and two properties are added, each with a concurrent twin.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it checks
   * - ``wishbone_cycle_abort``
     - halted: program-store read and write, a partial-select program-store write (ERR),
       register-file read and write (low and high word), CSR read, reads and writes of four
       unmapped addresses (the writes carry every command, W1C bit and IRQ_EN); running a
       one-word loop: program-store read and write and register-file write (ERR),
       register-file read, CSR read, an unmapped write. Each with CYC held 0, 1 and 2 more
       clocks, STB dropped and kept, and a read straight after the CYC-low edge (E3 for
       hold 0) or after four idle clocks: the responses the rule allows (none for a
       program-store read with hold 0; one after one wait state, or two transfers with
       hold 2, for the rest), none after the CYC-low edge, ``wb_dat_o`` unchanged after a
       cancelled read, the read after it answered with the right data and wait states, and
       the whole register file, CSR and program store equal to the state before with only
       the write's own effect. While running, the loop keeps running at its PC and after
       STOP the state equals a run with no transfers. Aborted CSR writes (IRQ_EN clear and
       set, W1C of STOPPED, START, STOP, W1C of KEY_OVERRUN) keep their effect, as the
       rule says of a one-wait-state write: 268 aborted transfers per width

=================================== =====================================================
property                            meaning
=================================== =====================================================
wb_slave.no_response_after_cyc_low  no ACK or ERR in a clock after an edge with CYC low
wb_slave.cancelled_read_keeps_data  ``wb_dat_o`` unchanged in the clock after a
                                    program-store read is cancelled
=================================== =====================================================

Two twins were restated for the master that may drop CYC: the classic-master twin now
allows CYC low in place of a held request, and the twin that asks for the program-store
read ACK two clocks after acceptance needs CYC high at the second edge.

Planted faults: ``wb_ack_o`` from ``pstore_read_pending`` without ``wb_cyc_i`` fails
no_response_after_cyc_low (and one_response and response_needs_transfer); the read data
register loaded by ``pstore_read_pending`` without ``wb_cyc_i`` fails
cancelled_read_keeps_data; both qualified by ``wb_stb_i`` in place of ``wb_cyc_i`` fail
all four. On the slave before the rule was implemented, ``wishbone_cycle_abort`` at
DIGITS = 12 fails in its four hold-0 program-store read runs (late ACK, ``wb_dat_o``
loaded, the read after it answered one clock late) and both checkers' new assertions fire.

Not covered: only a program-store read with hold 0 is a cancel; the other runs show the
responses the rule leaves in place (for a one-wait-state transfer, holds 1 and 2 are an
ordinary and a block transfer whose master drops CYC before sampling the last response).
The STB-for-CYC fault was planted in the formal harness only, not run in simulation.

Calculator tests
----------------

The calculator program (``ucode/calc.hex``) is tested at the top level, in the top-level
binaries at SCAN_DIV 40 and, with two short sequences, in the DIGITS = 12 binary at the
default SCAN_DIV 3686, through the ports only: the Wishbone BFM loads the image at address
0 and writes START with IRQ_EN; from then on keys go in through ``kp_row_o``/``kp_col_i``
and every display is read from ``disp_com_o``/``disp_seg_o``. The CSR is read only to see a
halt (``irq_o`` says when), before each START after the first (KEY_OVERRUN, below) and, at
the end, KEY_OVERRUN and KEY_AVAIL. A missing or empty image fails every test that needs
it. Each test's SCAN_DIV is the build's (``-DPCALC_SCAN_DIV``); every lit period must be
that many clocks, so a test and a build cannot disagree on it unnoticed.

Expected displays come from ``tests/model/calc_model.h``, written from the calculator
chapter: ACC, B, OP and the mode, one ``key()`` per accepted key, which returns the four
display codes and whether that key halts with DIV_ZERO. It is width-independent. Keys accepted while
the program is halted are never given to the model: START discards them, as the chapter
says, and the directed sequence ``keys_while_halted`` checks that they change nothing. The
discard is at START's accepting edge: a key accepted at that edge or later is given to the
model (``calc_start_key_*``, below). Where
the chapter leaves room, the model reads it so: B is never negative while typing (FIRST and SECOND are only entered with B = 0 or a digit).

::

   plant (bounce) --kp_col_i--> pundit_calc --disp_com_o/disp_seg_o--> capture
        ^                            |                                    |
        |  press, hold, release      | key_valid_o strobe                 | codes per lit period
        +---- test ----- key code ---+---> calculator model --> expected display

A key is pressed with 0 to 6 scan ticks of bounce, held 0 to 8 ticks after its strobe and
released with 0 to 4 ticks of bounce (from the plant's seed); contacts change only in the
middle of a tick period, as in the scan tests. Every strobe is also checked against the
keypad model (code, and at most 3 clocks after its acceptance edge), and the number of
strobes must equal the number of keys typed: none lost, none doubled.

Key takes. The strobes say what the keypad raised, not what the program took; the bound
checker ``tests/checkers/pcalc_key_take_checker.sv`` (``pcalc_key_take_bind.sv``, in every
top-level build) follows each raised key (``key_valid_o`` with ``key_code_o``) to the KEY
instruction that takes it. A KEY instruction is in X in the clock after ``issue_if``
issues OP = KEY; a raised key is *pending* from its strobe's clock until a KEY instruction
is in X or START's accepting clock (``key_if.discard``) ends, and reset drops it. A key
accepted at START's accepting edge has its strobe in the clock after that edge, so it is
pending after the discard. In every top-level test:

=================================== ================================================================
assertion                           meaning
=================================== ================================================================
a_take_is_key_instruction           ``key_if.take`` is high exactly in the clocks in which X holds
                                    a KEY instruction
a_discard_is_start                  ``key_if.discard`` is high exactly in the clocks in which a
                                    START reaches the sequencer (``ctrl_if.start``)
a_start_drops_unread_key            after START's accepting edge KEY_AVAIL is set exactly when a
                                    key was accepted at that edge
a_start_runs_from_edge              RUNNING is high in the clock after START's accepting edge,
                                    so a key accepted there is raised while the program runs
a_key_register_holds_raised_key     KEY_AVAIL equals "a key is pending": a KEY instruction that
                                    finds a key takes one the keypad raised and no earlier KEY
                                    took, one that meets a pending key takes it, and a second KEY
                                    after it finds none (and takes nothing, as the instruction
                                    set says)
a_key_register_code                 the key register's code is the pending key's
=================================== ================================================================

The calculator tests arm three more for as long as ``calc.hex`` is loaded (the DPI-C function
``pcalc_calc_key_rules_armed``, ``tests/top/calc_probes.cpp``):

=================================== ================================================================
assertion                           meaning
=================================== ================================================================
a_calc_no_key_lost                  a key raised while the program runs is taken before the next
                                    key is raised, unless the sequencer has halted since
a_calc_key_taken_in_time            it is taken within 61 x 16 = 976 clocks (the chapter's
                                    shortest time between two accepted keys, 61 ticks at the
                                    smallest SCAN_DIV), unless the sequencer halts first
a_calc_key_instruction_finds_key    every KEY instruction takes a pending key (the program's
                                    first instruction after START is no longer a KEY that drops
                                    a stale one, so there is no exception)
=================================== ================================================================

So every key raised while the program runs is consumed by exactly one KEY instruction of its
main loop, and no KEY instruction takes a key that was not raised. A key raised at the
halted calculator (after a DIV_ZERO halt) is consumed by START's discard, or overwritten by a
later key raised there: the chapter's "keys pressed at a halted calculator do nothing". The
tests check the overwrite too: before each START after the first, KEY_OVERRUN must be set
exactly when two or more keys were accepted at the halted calculator since the last START,
and it is then cleared (W1C), so that KEY_OVERRUN at the end speaks of the running program
only; and at the end KEY_AVAIL must be clear (the last key was taken). The discard is the
key register's own, at START's accepting edge (chapter *Keypad, display and scan tick*): a
key raised before that edge and not taken is dropped there; one raised at that edge or
later is raised while running (``a_start_runs_from_edge``), so ``a_calc_no_key_lost`` and
``a_calc_key_taken_in_time`` make the program take it, and ``a_calc_key_instruction_finds_key``
lets no second KEY instruction take it again: exactly one KEY instruction takes it. The
``calc_start_key_*`` tests put a key's acceptance at each clock from two before START's
edge to three after it.

Return stack. ``tests/checkers/pcalc_stack_probe.sv`` (``pcalc_stack_probe_bind.sv``)
reports the sequencer's ``stack_count`` at every clock out of reset through DPI-C; every
calculator test fails when it exceeds 3, the maximum of chapter *Shipped micro-programs*
(``stack_depth_max`` on the PASS line).

Display check. For each key, the digit periods that start after its strobe and no later
than the next strobe must, from some digit boundary on, all show the model's display, for
at least one whole frame; before that boundary every period must still show the previous
display (one display write per key, no intermediate pattern). The time from the
``key_valid_o`` strobe to that boundary is the calculator chapter's key-to-display time; it
must be at most 8 scan ticks (320 clocks), and its worst case over the keys that changed
the display is printed as ``worst_key_to_display``. At SCAN_DIV 40 strobes and boundaries
both fall just after a tick, so the figure comes in whole ticks. START is checked the same
way (display ``0``), and so is the blank display after a reset.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - test
     - what it checks
   * - ``calc_model_spec_figures``
     - no DUT: the model against ``tests/cases/calc_spec_figures.txt``, 28 figures typed in
       from the chapter (the value table, ``1 2 3 4`` shows 123, ``0 0 7`` shows 7,
       ``2 x 3 x`` shows 6, ``5 + =`` gives 10, ``2 + 3 = =`` shows 5 then 8, ``100 / 7 =``
       shows 14, ``-7 / 2 =`` shows -3, ``1 / 2 =`` shows 0, ``999 + 1 =`` and
       ``-999 - 1 =`` the error pattern, ``7 / 0 =`` the error pattern and DIV_ZERO)
   * - ``calc_directed``
     - the 47 sequences of ``tests/cases/calc_directed.txt``, each after a clear key:
       12 + 34 =, 5 - 9 =, 999 + 1 = (error), 7 / 0 = (error pattern, halted with
       DIV_ZERO only, then START), divide by zero from a chained ``/`` and from ``/ =``
       with ACC 0, 0 - 0 =, 2 x 3 x 4 =, 100 / 7 =, a fourth digit, leading zeros, clear in
       each of FIRST, OP, SECOND, RESULT and ERROR (the test fails if one is missed),
       repeated equals for each operation (the multiply up to overflow), negative results
       in chains, negative times and over negative, multiply overflow, the sign of zero
       results, a replaced operation, keys ignored in ERROR; keys pressed at the strobe of
       a multiply or divide key, so that their press and bounce overlap its work; knocks
       (chatter shorter than the debounce window) that must give no key; a reset half the
       divide's cycle limit after a divide or multiply key's strobe, then START
   * - ``calc_short_div40``, ``calc_short_div3686``
     - the two sequences of ``tests/cases/calc_short.txt`` as ``calc_directed`` runs its
       own: 12 + 34 = = then a clear pressed at the strobe of the last equals; 5 / 0 = (the
       DIV_ZERO halt), a 6 at the halted calculator, START (which discards it), 0 - 9 x, a
       knock, 2 = (21 keys). The name carries the build's SCAN_DIV: ``calc_short_div40`` in
       the three SCAN_DIV 40 binaries, ``calc_short_div3686`` alone in the SCAN_DIV 3686 one,
       where it takes about 22 s of CPU time
   * - ``calc_trap_pc_and_stack``
     - the calculator's figures of chapter *Shipped micro-programs*, typed in: 9 x 9 =,
       C 84 / 4 =, C 7 x 6 x and C 99 / 9 / each reach exactly 3 return-stack entries (the
       key handler, apply, the multiply or divide); C 7 / 0 = halts with DIV_ZERO only at
       PC 58, the TRAP of ``show_error``; then START, and all of it once more, so that a
       START that left the stack as the halt left it is seen
   * - ``calc_start_key_after_stop``, ``calc_start_key_after_div_zero``,
       ``calc_start_key_over_unread``
     - START's discard at the clock: the program halted by STOP (after an 8, so the display
       shows 8), by the DIV_ZERO halt of 7 / 0 = (the error pattern), or by STOP with a 3
       then accepted at the halted calculator and left unread; a 5 pressed without
       bounce and held 6 ticks past START, and START (sel 0x3, no idle gap) written so that
       the keypad accepts the 5 k clocks after START's accepting edge, for k = -2 .. +3, each
       k on a fresh block. The acceptance edge is the keypad model's, run ahead on the plant
       (the strobe must come exactly there); START's edge is its ACK's. Expected, from the
       calculator and scan chapters and the calculator model: k = -2, -1 dropped, the display
       shows 0 (START's clear); k = 0 .. +3 processed, 5. Checked: the halted display in
       every digit period before START, every digit period from the later of START's edge and
       the strobe plus 8 ticks on, one strobe per key, and at the end the CSR: RUNNING,
       IRQ_EN, no cause, KEY_AVAIL 0, KEY_CODE 5 (the discard keeps the code) and KEY_OVERRUN
       0, but 1 where the 5 came over the unread 3 before START's edge (START leaves
       KEY_OVERRUN; at the edge itself the discard empties the register first, so no
       overrun). The PASS line lists the display each k settled on. On the RTL and program
       before the discard (the first instruction a KEY that dropped the stale key), k = 0
       and k = +1 fail in all three tests (the display stays 0: the first KEY took the 5),
       and ``calc_start_key_over_unread`` also finds KEY_OVERRUN set at both
   * - ``calc_random_garnet``, ``calc_random_hematite``, ``calc_random_iolite``
     - 1,000 keys each: digits rich in 9 and 0, operations (subtract weighted), equals,
       an occasional clear (often in ERROR), knocks, 30 % of operation and equals keys
       followed by a key pressed at their strobe; a key that would divide by zero is
       replaced by a digit except up to three times a run, each followed by START

Each test prints ``worst_key_to_display``, the number of keys, overlapped keys, knocks,
DIV_ZERO halts and resets, the keys typed in each mode and ``stack_depth_max``. A
disagreement is reported with the sequence name (or the random test's name), the last 16
keys, the strobe's clock, the expected and the seen display. The calculator tests of one
SCAN_DIV 40 width take about 55 s of CPU time (DIGITS = 12, measured on a shared machine). At SCAN_DIV 3686 the worst key-to-display time
is one tick (3686 clocks, ``make test-top``): the program's work on a key is far shorter
than a tick, so the new display shows from the first digit boundary after the strobe.

============================ ==============================================================
seed                         used for
============================ ==============================================================
``SEED_EMBER``               initial state and BFM gaps of ``calc_directed``
``SEED_PLANT_DIRECTED``      bounce and key timing of ``calc_directed`` (XOR DIGITS)
``SEED_RANDOM_GARNET``,      the random tests: key stream from seed + DIGITS, bounce and
``SEED_RANDOM_HEMATITE``,    timing from seed XOR DIGITS, initial state and BFM gaps from
``SEED_RANDOM_IOLITE``       seed XOR ``SEED_FJORD``
``SEED_CEDAR``,              initial state and BFM gaps, and bounce and key timing (XOR
``SEED_PLANT_SHORT``         DIGITS), of ``calc_short_div<N>``
``SEED_DUNE``,               the same for ``calc_trap_pc_and_stack``
``SEED_PLANT_TRAP``
``SEED_START_KEY_STOP``,     initial state and BFM gaps of the three ``calc_start_key_*``
``SEED_START_KEY_DIV_ZERO``, tests, plus k + 2 for offset k; their plants' seeds XOR a
``SEED_START_KEY_UNREAD``    named salt (no bounce is drawn)
============================ ==============================================================

Not covered: two keys held at once and rollover; SCAN_DIV other than 40 and 3686, and at
3686 only the two short sequences at DIGITS 12 (no random keys, no reset in operation);
where in the program a reset lands (the test only times it from the strobe); that the error
pattern of a divide by zero is written before the halt rather than only shown after it; a
key accepted at START's edge with bounce, or with another key held.

Keypad, display and tick tests
------------------------------

``make test-scan`` builds one bench, ``pcalc_scan_bench`` (``tests/scan/``), with the scan
checkers bound in, and runs ``tests/scan/scan_unit_tests.cpp`` once per test with that
test's named seed. The bench holds flat-port wrappers of each unit:

=================== ===================================================================
instance            what
=================== ===================================================================
keypad              ``pcalc_keypad``; the test drives the tick (period 24), take,
                    overrun clear and START's discard
display             ``pcalc_display``; the test drives the tick (period 20) and writes
tick x 4            ``pcalc_scan_tick`` at SCAN_DIV 16, 40, 400,000 and 1,048,575
chain               scan tick, keypad and display wired as at the top, SCAN_DIV 3686
=================== ===================================================================

Expected values come from ``tests/model/scan_model``, clocked edge by edge beside the
bench. Its reading of the scanner section: the tick is high in the clock that ends at the
k-th edge after the reset edge exactly when k is a multiple of SCAN_DIV; a key is accepted
at the edge of its 61st pressed read, and ``key_valid_o``, ``key_code_o`` and the key
register change at that edge; at a tick edge the segment flops load from the display
register as it was before the edge, so a write in the clock of a tick shows one boundary
later. ``keypad_plant`` is an ideal 4x4 diode matrix (no ghost keys) whose contacts
bounce as random toggling for a burst, then rest. Contacts change only from 2 clocks after
a tick to 6 clocks before the next, so the synchronizer's and the row flop's latency never
move a read. ``display_capture`` follows ``disp_com_o``/``disp_seg_o`` every clock,
decodes each lit digit, measures every lit period and dark gap, and flags com that is not
one-cold, segments that change while a digit is lit, and digits out of order.

======================== ================================================================
test                     what it checks (target)
======================== ================================================================
tick_div<N>              N = 16, 40, 3686, 400000, 1048575: tick in exactly the model's
                         clocks, first tick SCAN_DIV clocks after reset, every period
                         SCAN_DIV (3 periods at 400,000, 2 at the specification's maximum,
                         which fills the 20-bit counter)
keypad_every_key         each of the 16 keys pressed 70 ticks: one key per press, its
                         table code, ``key_valid_o`` one clock wide
keypad_accept_timing     the strobe in the clock after the model's acceptance edge, exact
keypad_hold_long         held 5,000 ticks: one key
keypad_release_tick60    read pressed 59 ticks (released at tick 60): none; 60 ticks: none;
                         61 ticks: one
keypad_bounce_short      20 chatter bursts of 5 to 58 ticks on random keys: none
keypad_bounce_then_hold  10 presses with 2 to 40 ticks of bounce on press and release: one
                         each
keypad_two_keys          two keys at once: the first the scan meets (5+9 from 0 gives 5,
                         3+12 from 6 gives 12, and two more)
keypad_register          KEY_AVAIL set, overrun on an unread key with the new code, a
                         take keeps the overrun, host clear, take with no key, a key
                         accepted in the clock of a take: available, no overrun; a host
                         clear of KEY_OVERRUN in the model's acceptance clock of a new
                         overrun, once with KEY_OVERRUN clear before and once with it
                         set: KEY_OVERRUN set after, the new code held
keypad_discard           START's discard of an empty register, of an unread key (its
                         code kept) and of one with KEY_OVERRUN set (kept); a key accepted
                         at the discard edge over an unread key, with KEY_OVERRUN set and
                         clear before, and into an empty register: available, its code, no
                         new overrun, then taken as any key; a key accepted at the edge
                         before the discard, over an empty and over an unread register:
                         dropped, KEY_OVERRUN as the accept left it. Each expectation is
                         typed in from the chapter and also asked of the model; the
                         discard is driven in exactly the model's acceptance clock (or the
                         one after), and every strobe is at the model's edge, exact
keypad_default_div       chain at 3686: one key for a 70-tick hold, none for 59 ticks
display_timing           400 frames with random writes at random clocks, seg and com equal
                         to the model every clock; every lit period 20, no gap or glitch
display_write_boundary   writes in the tick clock, one after it, mid-digit and in the last
                         clock: each shows from the first boundary after its edge
display_codes            0..9, minus (1110) and every blank code (1010..1101, 1111) on
                         every digit
display_default_div      chain at 3686: 12 frames, every lit period 3686
reset_in_operation       reset of 1 to 3 clocks with a key mid-debounce, an unread key and
                         a lit display: row 0, digit 0, blank, no key; the held key is
                         counted from reset; the tick restarts
random_start_*           a key and a display write from three random initial states
scan_div_legal           ``pundit_calc`` with SCAN_DIV 16 and 1,048,575 elaborates in
                         Verilator and slang with no ``$fatal``
scan_div_refused         SCAN_DIV 15 and 1,048,576: Verilator reports USERFATAL and fails,
                         slang fails on ``$fatal``
======================== ================================================================

Each line reads ``PASS scan.<test>`` with the measured figures (tick period min/max and
first tick, lit period min/max, keys per press) or ``FAIL``; a missed target fails the
test, and so does any assertion of a bound checker.

Checkers (``tests/checkers/pcalc_scan_bind.sv`` binds them into every instance):

===================== ====================================================================
checker               assertions
===================== ====================================================================
scan tick             a tick exactly when SCAN_DIV clocks have passed since reset or the
                      last tick, never before
keypad                rows one-cold; rows drive the row of a shadow scan count (one clock
                      of lag allowed after a tick); ``key_valid_o`` in the clock after,
                      and only after, a shadow debounce count arrives at 2; the strobed
                      code is the table code of the shadow position and reaches the key
                      register; ``key_code_o`` holds between keys; KEY_AVAIL set by a key,
                      cleared by a take or START's discard (which keeps the code), else
                      unchanged; KEY_OVERRUN set by a key over an unread one without a
                      take or discard, not by a key in the clock of a take or discard,
                      set by nothing else, sticky until the host clears it
display               com one-cold; com is the digit a shadow counter of the ticks selects;
                      segments equal a shadow display register loaded only at boundaries;
                      nothing moves except in the clock after a tick
===================== ====================================================================

The keypad checker's shadow scan and debounce counters run from the tick and the
synchronizer's output ``u_col_sync.q_o``, the one internal name it uses, so it needs
nothing else of the keypad's internals. Each of the 20 assertions the checkers had before
START's discard has been seen to fire on a planted fault, one fault per run, in stand-ins
of the three units written from this specification and kept outside the repository; every
fault also failed the matching C++ test. The four added with the discard were seen to fire
on one-line faults in a copy of ``pcalc_keypad.sv``, each failing ``keypad_discard`` too:
the discard ignored in KEY_AVAIL's update (``a_discard_clears``), ignored in the overrun
rule (``a_no_overrun_on_discard``, ``a_overrun_only_on_unread``), and the code reset by the
discard (``a_discard_keeps_code``).

Top-level tests (``tests/scan/top_scan_tests.cpp``, in the top-level binary at SCAN_DIV 40)
put the plant on ``kp_row_o``/``kp_col_i`` and the capture on ``disp_com_o``/``disp_seg_o``:

===================== ====================================================================
test                  what it checks
===================== ====================================================================
scan_top_keys         all 16 keys, some with bounce: one ``key_valid_o`` per press with
                      its code; CSR KEY_AVAIL, KEY_CODE and KEY_OVERRUN after each, the
                      W1C clear; a press released at tick 60 gives none
scan_top_key_program  a program loops on COND_KEY, then KEY R3 and HALT: R3 holds the
                      code as two decimal digits, KEY_AVAIL is clear, KEY_CODE kept
scan_top_display      SUB 005 - 123 then DSPS shows minus, 1, 1, 8; DSPD of 4321 with
                      blank mask 0101; DSPD with every digit blanked; each shows from the
                      first boundary after the write and never in the digit lit at it
scan_top_reset        reset with a key held mid-debounce and a lit display: digit 0,
                      blank, row 0, no key; the held key gives one key after reset
===================== ====================================================================

Every top-level test also checks every lit period at 40 clocks with no glitch or gap. At
the top the strobe may trail the model by up to 3 clocks; the exact edge is a unit check.
Not covered: ghost keys and synchronizer metastability (the plant is ideal), a host clear
of KEY_OVERRUN in the same clock as a new overrun at the top level (it is a unit check in
``keypad_register``), and the tick phase at the top level, which is taken from the
harness's reset. Each bench's two keypad plants are seeded with the test's seed XOR the
named salts ``SEED_SALT_PLANT`` and ``SEED_SALT_CHAIN_PLANT``.

Sequencer model and random programs
-----------------------------------

``tests/model/seq_model.h`` is the instruction-level model of the sequencer, written from
the instruction set, pipeline and host interface sections of this specification. One
``execute()`` is one instruction that sees the state every earlier instruction left, which is
what forwarding must give the D stage; arithmetic comes from the arithmetic model. Checks
run in the specification's priority: an undefined encoding, then a taken CALL or RET the
stack cannot serve (BAD_OPCODE), then a non-BCD operand or digit immediate (INVALID), then a
taken TRAP (DIV_ZERO). A faulting instruction commits nothing and is not counted. Host
commands act as the CSR's do: START, CONTINUE and STEP only while halted, STOP only while
running. Where the specification leaves room, the model reads it so:

========================== ================================================================
case                       reading
========================== ================================================================
DC_INC_NN on NOP, DSPS,    "this instruction's N" is the N flag as it stands, since these
DSPD                       operations leave the flags alone
SUBX with a negative       writes neither rd nor X, but sets the flags and the sign nibble
result                     (1110); Z is 0
LDI, KEY                   write the whole register, other digits 0; KEY code 12 gives
                           digits 1 and 2; Z from the value written, C and N 0
DSPD at DIGITS 3           display digit 3 is rs digit 3, which reads 0
COND of CONT               unused, but 13..15 are still BAD_OPCODE
CONTINUE                   leaves the causes set; only START and the W1C bits clear them
STOP at edge Es            drops the instruction in D even when it is a HALT (STOPPED, PC
                           on the HALT); a fault in D at Es wins (its cause, no STOPPED);
                           a HALT in X at Es completes (DONE only)
key arrival                a key taken while halted is seen by the next instruction; the
                           one-clock shadow after a KEY take is below the model's grain;
                           START drops an unread key (KEY_OVERRUN and the code stay), so
                           a key arriving at a halt is seen after STEP or CONTINUE only
========================== ================================================================

The model self-test (``make test-seq-model``, host compiler only) runs at DIGITS 3, 12 and
16:

================= ========================================================================
check             what it checks
================= ========================================================================
multiply          the specification's multiply on 402 operand pairs (all nines included)
                  against 128-bit integer products, instruction count exactly 2 + D + the
                  multiplier's digit sum; worst 32, 122, 162 against 10*D+8 = 38, 128, 168
divide            the divide (placed across the 255 -> 0 wrap) on 401 pairs, quotient and
                  remainder, count exactly 5 + 3D + the quotient's digit sum; worst 41,
                  149, 197 against 12*D+8 = 44, 152, 200; zero divisor: DIV_ZERO at the
                  TRAP after one instruction, no register changed
fault kinds       every undefined field, SLD/SRD with rd = rs, stack overflow and
                  underflow, INVALID for each operand route (rd, rs, counter rs, digit
                  immediates; top digit too) and the routes that must not fault; the
                  priorities; taken and untaken TRAP and HALT; PC wrap
run control       STEP (PC after a taken branch, DONE on a HALT), STOP before the first
                  and between instructions, CONTINUE, START clearing causes and the stack,
                  commands ignored in the wrong state, reset
three-way branch  exit on LC = 0, repeat while COND holds, go to TARGET
conditions        flags seen one instruction late, counters after the own counter
                  operation, DC_INC_NN's own DCZ, DC and LC limits, keys and overrun
random sweep      400 random programs per width all end; together they execute every OP,
                  CNT, NEXT and COND, reach every fault cause and plant every fault kind
================= ========================================================================

Random programs (``tests/model/random_program.h``) end whatever their data: the only
backward branches are loop tails that count LC down (BR LCNZ or a three-way branch) or DC
down or up (BR DCNZ), and a loop body never touches its own counter; a stand-alone three-way
branch counts LC down; forward branches land on the same nesting level; calls go only to
later subroutines, so four frames fill the stack and never overflow it. About one segment
item in five is a pair whose second instruction depends on the first while that one is still
in X: DC after DC_INC_NN, the key after a KEY take, flags, both registers of a double
shift, the DC digit of a register just written. Registers take random BCD values with runs
of nines and zeros and random digits above DIGITS; one program in seven has a non-BCD digit.
One program in seven has a planted fault (undefined field, rd = rs double shift, non-BCD
digit immediate, RET on an empty stack, a CALL recursion that fills the stack, TRAP ALWAYS).

The top-level tests (``tests/random/test_random.cpp``) run each program on the block and
the model through the same host operations and compare all eight registers and the CSR's PC,
RUNNING, causes, flags, KEY_AVAIL, KEY_CODE and KEY_OVERRUN:

============================= ==============================================================
test                          what it checks
============================= ==============================================================
random_programs_run           250 programs: START, compare at halt; irq_o rises exactly
                              N + 2 clocks after START's ACK for N instructions completed,
                              so no branch, call or fault costs a bubble
random_programs_step          250 programs: a HALT before the entry puts PC there; STEP by
                              STEP, compared after each (up to 160), then CONTINUE
random_programs_stop          250 programs: STOP at a random clock within the run; the
                              instructions completed follow from the two accepting edges
                              (one less than their distance), with the readings above
random_programs_initial_state 24 programs, each on a fresh block from random initial
                              state: the CSR shows the reset state; in 20 every non-BCD
                              digit of every register is rewritten with a BCD digit
                              through the host port before START (the BCD digits keep
                              their power-up values), and those 20 must execute at least
                              200 instructions in all; every sixth program keeps its
                              power-up registers, a deliberate INVALID case counted
                              apart (``kept_power_up``, ``kept_invalid``)
============================= ==============================================================

In a quarter of the run programs, and of the step programs that reach the chosen step, a
key is pressed while the sequencer is halted and the model takes it at that boundary; the
START of a run program then drops it, in the model as in the block, so the program finds
KEY_AVAIL clear and the code of the dropped key. Each test carries on after a mismatch, resetting
both sides; a mismatch names the seed, the program index, its entry and any planted fault,
and gives the last instructions and the next one disassembled. The PASS line counts
programs, instructions, faulting programs, steps, keys and what each STOP met. The
initial-state test derives its seeds by a named scheme: program i takes harness seed
``SEED_INITIAL_STATE_HARNESS + i`` and runner seed ``SEED_INITIAL_STATE_RUNNER + i``.

The comparison was seen to catch three planted model faults (three-way repeat taken as
TARGET, CALL pushing its own address, DC_INC_NN counting on the previous N), each in at
least two of the tests. A longer run of 5,000 programs per test at DIGITS 3, 12 and 16
(200 for the initial-state test) found no mismatch. Not compared: X, sign,
LC, DC and the return stack directly (only through their effects), the display register
(the display tests cover it), keys arriving while running, reset during a program and IRQ_EN
changes.


Formal proofs
-------------

``make formal`` (not part of ``make test``) runs SymbiYosys on one harness per unit in
``tests/formal/``, or per group of units where a property is about them together
(``runctl``, ``pstore``): the units with their interfaces, every input of every other side
free, and a property module bound into a unit or instantiated beside them. Each property is
its own sby task, proved with ``mode prove`` and the ``abc pdr`` engine, so a pass is an
unbounded proof from reset (pdr finds the inductive invariant itself; there is no depth
bound). Each task prints ``PASS
formal.<unit>.<property>`` or ``FAIL`` with the failing assertion; a counterexample, an
undecided proof (``UNKNOWN``), a time-out (120 s per task) or a tool error fails, and the
target exits non-zero. Work folders are ``build/formal/<unit>_<property>``. The whole of
pundit_calc's run (104 tasks since START's discard) took 2.8 minutes with four tasks at a
time on this shared machine (``make formal-calc FORMAL_JOBS=4``), most of it the ``exec``
tasks (about 400 s of the tasks' 530 s together); the seven ``pstore`` tasks took 44 s.

Yosys reads the design through ``read_slang``, which takes only immediate assertions or a
one-expression ``assert property``, so each formal property is one expression over the
unit's signals and a few history registers in the property module (for example the
previous ``key_valid_o``). A one-bit register that starts at 0, the only initial value in
these files, makes the solver start in reset; after that ``rst_i`` is free, so reset in
operation is covered. Properties are checked outside reset, as ``disable iff (rst_i)``.

=========== ======================================================================= ==========
harness     free inputs and assumptions                                             parameters
=========== ======================================================================= ==========
wb_slave    the bus, RUNNING, PC, causes, flags, store, register-file and key read  none
            data; assumed: the master may drop CYC at any clock; with CYC high it
            holds STB, ADR, WE and SEL (and DAT on a write) until the response
useq        host commands, the instruction word (any program), the execute unit's   DIGITS 12
            operand checks, forwarded flags and X negative, KEY_AVAIL; nothing
            assumed
keypad      the tick (in any clock, not only every SCAN_DIV-th), columns, take,     none
            START's discard and overrun clear; nothing assumed
display     the tick (any clock), display writes; nothing assumed                   none
scan_tick   no inputs but reset                                                     SCAN_DIV
                                                                                    16, 3686,
                                                                                    1048575
alu         every input, all 16 operation codes; nothing assumed ("inputs are BCD"  DIGITS 3,
            guards the equivalence properties)                                      16
exec        the sequencer side of issue_if, RUNNING, the key code, the host port;   DIGITS 3,
            five assumptions, listed under the execute stage proof below            4, 12
runctl      ``pcalc_useq`` and ``pcalc_wb_slave`` through one ``pcalc_ctrl_if``, as  DIGITS 12
            in ``pundit_calc``: the bus (any master, reset in any clock), the
            instruction word, the execute unit's checks, flags and X negative,
            the key register, store and register-file read data; nothing assumed
pstore      ``pcalc_pstore`` with the RAM wrapper's behavioural model,              DIGITS 12
            ``pcalc_wb_slave`` and ``pcalc_useq`` wired as in ``pundit_calc`` (the
            sequencer fetches from the store): the bus (any master), the execute
            unit's checks and flags, the key register, register-file read data;
            nothing assumed; the RAM's output after a disabled edge (``'x``) is any
            value in every clock (``setundef -anyseq``)
=========== ======================================================================= ==========

Free inputs make each proof hold for more than the block can do (commands in any run state,
ticks back to back), so a pass covers every use at the top level. The Wishbone properties
follow a model of the transfers that reads the bus alone: a strobe is accepted when none is
open and no response is on the bus; it stays open until its response.

=================================== =====================================================
property                            meaning
=================================== =====================================================
wb_slave.ack_err_exclusive          ACK and ERR never together
wb_slave.one_response               no second response before the next acceptance
wb_slave.response_needs_transfer    a response only one clock after an acceptance, or an
                                    ACK two clocks after a program-store read
wb_slave.response_in_time           no accepted transfer is left without its response
                                    past that clock
wb_slave.err_no_side_effect         no ERR for a transfer that made a store request, a
                                    register-file write, a CSR write, a command strobe,
                                    a cause clear or a key overrun clear
wb_slave.discard_is_start           ``key_if.discard`` is high exactly in the clock in
                                    which a START is accepted: by the bus model, a CSR
                                    write with bit 8 and ``wb_sel_i[1]`` set, while
                                    RUNNING is low
useq.no_issue_halted                no issue while RUNNING is low
useq.no_issue_on_fault              a faulting or trapping D instruction never issues
useq.stack_count_max                the return stack never holds more than 4 entries
useq.fault_halts                    RUNNING is low the clock after a fault while running
useq.no_issue_undefined_op          no issue of a word with OP 25..31
useq.no_issue_undefined_cnt         no issue of a word with CNT 15
useq.no_issue_undefined_next        no issue of a word with NEXT 7
useq.no_issue_undefined_cond        no issue of a word with COND 13..15
useq.no_issue_reserved_bits         no issue of a word with bits 9:8 not 00
useq.no_issue_double_shift_same     no issue of SLD or SRD with RD equal to RS
useq.no_issue_digit_imm_over_nine   no issue of LDI, SHLI, SHRI or CNT DC_IMM with
                                    IMM[3:0] over 9
useq.no_issue_rd_not_bcd            no issue when rd is an operand (ADD, SUB, CMP, ADDX,
                                    SUBX, SLD, SRD) and the execute unit flags it non-BCD
useq.no_issue_rs_not_bcd            the same for rs (the reads column of the operation
                                    table and CNT DC_RS0, DC_RS1, LCD_DCRS0, LCDEC_DCRS1)
useq.undefined_halts_bad_opcode     an undefined encoding in a valid D while running
                                    leaves RUNNING low and BAD_OPCODE set a clock later
runctl.x_running                    RUNNING is high in every clock that follows an edge
                                    with an issue and no reset (an instruction in X),
                                    reset clocks included
runctl.issue_running                an issue only with D valid while RUNNING is high
runctl.double_shift_distinct        no SLD or SRD with RD equal to RS issues
runctl.host_write_halted            no register-file host write while RUNNING is high
pstore.write_running_err            a program-store write accepted while RUNNING is high
                                    is answered with ERR in the next clock
pstore.write_partial_err            the same for one with a partial select
pstore.ram_write_allowed            the RAM is written only at the edge of a
                                    program-store write accepted while halted with all
                                    four selects, at its word, with its data: a refused
                                    write changes no word
pstore.allowed_write_lands          every such write writes the RAM at its edge, at its
                                    word, with its data
pstore.read_returns_ram_word        a program-store read's ACK comes two clocks after
                                    its acceptance and carries, whole, the RAM's output
                                    of the clock after the accepting edge, at which edge
                                    the RAM read the read's word and wrote nothing
pstore.fetch_port_sequencer         at every edge with ``fetch.en`` the RAM reads
                                    ``fetch.addr``, writes nothing and the host makes no
                                    request: a host read never disturbs a fetch
pstore.fetch_word_is_ram_word       the fetch port's instruction is the RAM's output
keypad.rows_one_cold                kp_row_o has exactly one line low
keypad.debounce_range               the debounce count stays within 1..63
keypad.key_valid_one_clock          key_valid_o is never high two clocks running
keypad.avail_falls_only_at_drop     KEY_AVAIL falls only at an edge whose clock had a
                                    take or START's discard (or at reset)
keypad.drop_keeps_only_new_key      after such an edge KEY_AVAIL is set only with
                                    ``key_valid_o``, for a key accepted at that edge
keypad.no_overrun_at_drop           KEY_OVERRUN never rises at such an edge
display.com_one_cold                disp_com_o has exactly one line low
scan_tick.tick_not_consecutive_divN no tick in two consecutive clocks, at SCAN_DIV N
scan_tick.div_count_below_divN      the divider count stays below SCAN_DIV N
=================================== =====================================================

The ten ``useq`` properties after ``fault_halts`` do not use the sequencer's decode: the
store's output word (``fetch.instr``, the D instruction) is decoded by
``tests/checkers/pcalc_spec_fault_decode.sv`` from the encoding tables of ``doc/isa.rst``
alone, and the module is shared by the proof and the twins. The proofs use these internal names besides the ports and interfaces: ``d_fault`` and
``stack_count`` in ``pcalc_useq``, ``debounce_q`` (the 6-bit debounce count) in
``pcalc_keypad``, ``div_count_q`` (the 20-bit divider count) in ``pcalc_scan_tick`` and
``csr_write`` (an accepted CSR write) in ``pcalc_wb_slave``. The debounce count's upper
bound, 63, is its 6-bit full scale, so only the floor of 1 can be broken.

The same properties are written again as concurrent assertions in
``tests/checkers/pcalc_formal_twins.sv`` (``|->``, ``|=>``, ``##1``, ``$past``), bound into
``pundit_calc`` by ``pcalc_formal_twins_bind.sv``, so every top-level test checks them on
the real block in Verilator. The twins also assert the formal master assumption on the
harness's Wishbone model, and split the response time in two (one clock after acceptance,
and the ACK two clocks after a program-store read with no ERR). Four sequencer twins have
no proof, as the useq harness has no register file: the read ports carry the D
instruction's RD and RS fields, and an operand whose register-file value has a digit over 9
within DIGITS never issues unless X writes that register in the same clock (forwarding),
whatever the execute unit's bad flags say. The run-control and program-store properties
have their twins in ``tests/checkers/pcalc_store_formal_twins.sv``
(``pcalc_store_formal_twins_bind.sv``), described with their proofs below.

Arithmetic unit proof
~~~~~~~~~~~~~~~~~~~~~

``tests/formal/alu.sby`` proves ``pcalc_alu`` equal to a ripple-carry reference at
DIGITS = 3 and 16. The reference is ``tests/checkers/pcalc_alu_ripple_ref.sv``. It is written
from this specification and from the listings' adder/subtractor (section 5-1), not from the
RTL: one BCD digit adder per digit (a 4-bit add, plus six on a carry out or a sum over nine),
with the carry rippling from digit to digit. Subtraction adds the 9's complement of the
subtrahend with a carry-in of one. A negative result takes the listings' correction: the low
digit through a digit adder with one added, the other digits 9's-complemented. One
difference, named in the file, is that the reference ripples the low digit's carry on
through the upper digits, as this block does. The listings drop that carry, so 100 - 200
gives minus 090 there. NINES, TENS, PASS, SHL and SHR come from the operation table. TENS
is written digit by digit: zeros stay zero up to the lowest non-zero digit d, which becomes
10 - d, and every digit above it is 9's-complemented. Codes outside the table behave as
PASS.

The harness (``pcalc_formal_alu_top.sv``, ``pcalc_formal_alu_props.sv``) leaves every input
free, all 16 operation codes included. Nothing is assumed: "inputs are BCD" is a guard in
each equivalence property, not an assumption. So the properties that must hold for any input
are proved for any input: the bad flags, and the invariants of ``pcalc_alu_checker``, which
the harness also states as immediate assertions.

============================= ==================================================================
property (``d3_``, ``d16_``)  meaning
============================= ==================================================================
eq_result, eq_x               result_o and x_o equal the reference, for BCD a, b, X, digit_in
eq_sign, eq_formatted         sign_o, and formatted_o = {reference sign, reference result}
eq_carry, eq_zero,            C, Z and N equal the reference
eq_negative
eq_a_bad, eq_b_bad            a_bad_o, b_bad_o equal the reference, for any input
chk_result_bcd, chk_x_bcd     the result and x_o are BCD when the inputs are
chk_sign_legal                sign_o is 0000, 0001 or 1110, for any input
chk_not_carry_and_negative    C and N never both set, for any input
chk_formatted                 formatted_o = {sign_o, result_o}, for any input
chk_zero                      Z equals (result_o = 0), for BCD inputs
chk_a_bad, chk_b_bad          the bad flags match the operands' digits, for any input
============================= ==================================================================

Each of the 34 tasks uses ``mode prove`` with ``abc pdr``. The unit is combinational, so
each property is decided in the first frame. One d16 task takes about 11 s, and the whole
file takes about 30 s with four tasks at a time.

``chk_zero`` holds for BCD inputs only. With a non-BCD operand Z can disagree with the
result (at DIGITS = 3, SUB with a = 0FE hex and b = 164 gives result 000 with Z = 0): the
adder's digit signals mean nothing for such an operand, which faults in D, so its flags
never commit. The proof found this case; the checker and the property are guarded by
"inputs are BCD" for Z, as for the result.

The reference checker ``tests/checkers/pcalc_alu_ref_checker.sv``, bound into every
``pcalc_alu`` by ``pcalc_alu_ref_bind.sv``, runs the same reference module in simulation.
It compares every output on every settled time step, with the same BCD guard; the unit has
no clock, so these are deferred immediate assertions (``assert final``), and every
top-level and every ``test-alu`` build includes it. The 17 properties are also concurrent
assertions, ``tests/checkers/pcalc_alu_ref_twins.sv``, bound into ``pcalc_exec`` on its
clock and its ALU instance's ports, so every top-level test checks them at each edge on
the operands the X stage holds.

Planted faults, one line each, in a copy of the RTL outside the repository:

================================================ ==================================================
fault                                            caught by
================================================ ==================================================
add-six on a sum over 10 instead of over 9       eq_result, eq_x, eq_carry, eq_negative, eq_sign,
(``pcalc_alu_digit``)                            eq_zero, eq_formatted, chk_result_bcd, both widths;
                                                 the reference checker (999 + 001)
negative correction drops the low digit's        eq_result, eq_formatted, both widths; the
carry, as the listings do (``pcalc_alu``)        reference checker in the ALU bench and in the
                                                 DIGITS = 12 top-level ``arithmetic_corner_cases``
                                                 (100 - 200 gives minus 090)
SUBX sign from the D-digit group instead of      eq_result, eq_x, eq_negative, eq_sign,
D + 1 (``pcalc_alu``)                            eq_formatted, both widths
prefix propagate combined with OR instead of     eq_result, eq_x, eq_carry, eq_negative, eq_sign,
AND (``pcalc_alu_prefix``)                       eq_formatted, both widths
================================================ ==================================================

Not covered: the proof covers the unit alone, not how the execute unit decodes operations
for it or commits its results. DIGITS 4 to 15 are checked only in simulation. Z, the results
and x_o for non-BCD inputs are not compared, because they are unspecified.

Execute stage and register file proof
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tests/formal/exec.sby`` proves ``pcalc_exec`` (with the real ``pcalc_alu``) and
``pcalc_regfile`` together at DIGITS = 3, 4 and 12, one task per property and width
(``exec.<property>_d<W>``, abc pdr, 300 s per task). Free inputs: the sequencer side of
``pcalc_issue_if`` (any instruction stream), RUNNING, the key code and every
``pcalc_rf_host_if`` signal. A refused host write is the write strobe low while index, half,
lanes and data show the request, as the slave drives them. The harness keeps a shadow
register file written only from what the interfaces commit: X write port A (rd), port B (rs,
the second word of SLD and SRD) and accepted host writes, one digit at a time as the address
map places them (half 0 digits 7..0, half 1 digits 15..8, lane *n* digits 2n+1..2n, digits at
or above DIGITS dropped). Storage is not reset, so a shadow digit counts as known only once a
write names it; only known digits are compared, and reset forgets them.

::

   issue_if (free) --> pcalc_exec --rf_if--> pcalc_regfile <--rf_host_if (free)
                          |   rd_seen, rs_seen    |  read ports, host rdata
                          v                       v
                   shadow file: X ports A, B + accepted host writes --> properties

================ ==========================================================================
property         meaning
================ ==========================================================================
fwd_rd           in a valid D while running, ``rd_seen`` (the rd value loaded into X) is the
                 shadow's rd after the X instruction's writes, for every pairing of rd and
                 rs with the two write ports
fwd_rs           the same for ``rs_seen``
rs_digits        ``d_rs_digit0`` and ``d_rs_digit1`` (DC loads) are rs's digits 0 and 1
rd_bcd_check     ``d_rd_bad`` is never set for a forwarded rd, is set when a known
                 register-file digit is over 9, and clear for a fully known BCD word
rs_bcd_check     the same for ``d_rs_bad``
host_refused     after a clock with no accepted host write, both read ports and the host
                 read port (digits at or above DIGITS as 0) show the shadow
host_accepted    the same after an accepted host write: exactly its selected digits changed
================ ==========================================================================

Assumed, each proved by ``runctl`` on the same signals (next section): the first clock is
in reset; an issue comes only from a valid D instruction while running
(``runctl.issue_running``, and ``useq.no_issue_halted``); no SLD or SRD with rd equal to rs
issues (``runctl.double_shift_distinct``, and ``useq.no_issue_double_shift_same``); RUNNING
stays high while an instruction is in X (``runctl.x_running``); a host register write only
while halted (``runctl.host_write_halted``). The proof uses ``rd_seen`` and ``rs_seen`` in
``pcalc_exec`` besides the interfaces.
``tests/checkers/pcalc_exec_formal_twins.sv``, bound into ``pundit_calc`` by
``pcalc_exec_formal_twins_bind.sv``, instantiates the same shadow module
(``tests/checkers/pcalc_exec_shadow.sv``, shared with the proof) and holds the seven properties as
concurrent assertions, and asserts the four assumptions on the real block, so every
top-level test checks them.

Faults planted one at a time in copies of the RTL, each run against all 21 tasks:

=============================================== ===========================================
fault                                           tasks that fail
=============================================== ===========================================
rd takes port B's data when port A matches      fwd_rd at 3, 4, 12
rs matched against port B with rd's index       fwd_rs, rs_digits, rs_bcd_check at 3, 4, 12
rd check not masked when port B forwards        rd_bcd_check at 3, 4, 12
host half boundary at digit 2 instead of 8      every task but rs_digits, at 3, 4, 12
host digits written without the write strobe    all 21, host_refused included
high host half written inverted                 every task but rs_digits, at 12 only
=============================================== ===========================================

The last line is why DIGITS = 12 is proved: below nine digits the high half has no
storage. Each of the twins' rd and host properties fired in the DIGITS = 12 top-level test
on a copy with the first or fourth fault. A cover run (smtbmc, not part of the target)
reaches every forwarding case with rd and rs fully known: A to rd and B to rs, A to rs and
B to rd, rd equal to rs written by A or by B, both ports writing other registers, and
neither.

Run control: the execute-stage assumptions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tests/formal/runctl.sby`` proves what the execute-stage proof assumes, on the sequencer
and the slave together (``pcalc_formal_runctl_top.sv``, ``pcalc_formal_runctl_props.sv``):
``pcalc_useq`` and ``pcalc_wb_slave`` share one ``pcalc_ctrl_if`` instance, as in
``pundit_calc.sv``, so RUNNING is the sequencer's ``running_q`` and every command that can
end a run (STOP from a CSR write, and the slave's gating of START, STEP and CONTINUE by
RUNNING) comes from the real slave driven by a free bus. Everything else the sequencer reads
is free: the instruction word (any program, any fault), the execute unit's operand checks,
forwarded flags and X negative, KEY_AVAIL. Nothing is assumed but the first clock's reset.

The assumption and its proof, signal for signal:

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - assumed in ``pcalc_formal_exec_props``
     - its signals, as ``pundit_calc`` connects them
     - proved as
   * - ``m_x_running``: not (``x_pending_q`` and not ``running``)
     - ``x_pending_q``, the props' own register: cleared at an edge with ``rst_i`` high,
       else loaded with ``issue``; ``issue`` is ``issue_if.issue`` (the sequencer's
       ``d_issue``), ``running`` is ``ctrl_if.running`` (its ``running_q``)
     - ``runctl.x_running``
   * - ``m_issue_running``
     - ``issue_if.issue``, ``issue_if.d_valid``, ``ctrl_if.running``
     - ``runctl.issue_running``
   * - ``m_double_shift_distinct``
     - ``issue_if.issue``, ``issue_if.op``, ``issue_if.d_rd``, ``issue_if.d_rs``
     - ``runctl.double_shift_distinct``
   * - ``m_host_write_halted``
     - ``rf_host_if.we`` (the slave's write strobe), ``ctrl_if.running``
     - ``runctl.host_write_halted``

``pcalc_formal_runctl_props.sv`` builds ``x_pending_q`` exactly as the execute-stage props do
and states each property with the assumption's own expression, on the interface members the
execute harness takes as free inputs and ``pundit_calc`` connects. The execute-stage
assumptions are not gated by reset, so neither are these: they are proved in every clock
after the first, reset clocks included. The first clock is the solver's start state, before
the first reset edge; there the execute-stage proof checks nothing, and that edge clears
``x_pending_q``, X's valid bit and the shadow's knowledge, so nothing the assumption says
there reaches a checked clock. The proof covers every way RUNNING can fall: a fault, TRAP or
HALT in D or X, STOP, and reset. Why it holds: an issue needs ``d_valid_q``, which is set
only at a run's start and cleared with any run end (a taken HALT, the stepped instruction, a
fault or an accepted STOP), so an instruction issued at an edge is followed by a clock with
``running_q`` high; the issue strobe is itself suppressed by a STOP accepted in its clock. No
proof assumes the execute unit: the sequencer's inputs from it are free, so the two proofs
do not rest on each other.

The twins in ``pcalc_store_formal_twins.sv`` (``a_runctl_*``) state the same four on the
real block, as ``pcalc_exec_formal_twins.sv`` already did for the assumptions; the twins
skip reset clocks, as every twin does. All four tasks take about 2 s together.

Program store proof
~~~~~~~~~~~~~~~~~~~

``tests/formal/pstore.sby`` proves the program store's host and fetch rules on
``pcalc_pstore`` with the RAM wrapper's behavioural model (``pcalc_ram_256x32.sv`` without
``PCALC_ASAP7_MACROS``), ``pcalc_wb_slave`` and ``pcalc_useq``, wired as in ``pundit_calc``,
the sequencer fetching its own instructions from the store (``pcalc_formal_pstore_top.sv``,
``pcalc_formal_pstore_props.sv``). The properties follow the host section's transfers, modelled
from the bus and RUNNING alone by ``tests/checkers/pcalc_pstore_bus_model.sv`` (shared with
the twins): a strobe accepted when none is open and no response is on the bus; a
program-store write *allowed* when accepted while RUNNING is low with all four selects. The
RAM's port is observed by the store's own names ``ram_en``, ``ram_we``, ``ram_addr`` and
``ram_rdata`` (fixed for bound checkers). The seven tasks take about 50 s in all, most of it
Yosys reading the 8,192-bit array; each task fails within its 120 s only by a
counterexample, which the task's ``vcd_sim`` writes with Yosys' simulator.

The properties stop at the RAM's port. With the behavioural model's array (``mem[addr_i]``
written at an enabled edge with ``we_i``, read at every enabled edge, read before write) they
give the chapter's rules: ``ram_write_allowed`` and ``allowed_write_lands`` say the array is
written exactly by the allowed writes, so a write refused while the sequencer runs changes
no word; ``read_returns_ram_word`` says a host read returns the array's word at its address
as the RAM read it, which is then the last word an allowed write stored there;
``fetch_port_sequencer`` and ``fetch_word_is_ram_word`` say every fetch is the array's word
at the fetch address, with no host read or write on the port in that clock. The last step,
the array's contents, is the RAM proof's (next section), which also gives the end-to-end
statement. A free-address form of the whole (one shadow word at a free constant address,
compared with every acknowledged read and every fetch through the array) was run with abc pdr
and did not finish: 600 s per task on the whole harness, 16 minutes on the RAM model alone,
on this shared machine. Pdr has to learn the shadow's agreement with each of the 256 x 32
bits as a clause of its own, with the address in it. The contents are also checked in
simulation: the twins' shadow of all 256 words
(``tests/checkers/pcalc_pstore_shadow.sv``), written only by the allowed writes, is compared
with every acknowledged program-store read and every fetch, every bit, in every top-level
test (``a_pstore_read_last_written``, ``a_pstore_fetch_last_written``). The shadow forgets its
words at every reset, as a simulation from random initial state has no other start it can
tell, so a word is checked across a reset only by the tests that read it back.

RAM proof
~~~~~~~~~

``tests/formal/ram.sby`` proves the RAM wrapper's behavioural model alone (the file
``rtl/pcalc_ram_256x32.sv`` itself, without ``PCALC_ASAP7_MACROS``), every port input free,
at one watched address A that the solver picks at the start and that never changes
(``pcalc_formal_ram_top.sv``, ``pcalc_formal_ram_props.sv``). A pass holds for every A, every
port sequence and any power-up contents. As in the ``pstore`` harness, the output after a
disabled edge is any value in every clock (``setundef -anyseq``). ``read_slang`` drops the
``anyconst`` attribute, so A is a register with no reset and no initial value that loads
itself: the solver starts it at any value and it holds.

=============================== ==========================================================
property                        meaning
=============================== ==========================================================
ram.read_last_written           in the clock after an enabled edge at A without ``we_i``,
                                ``rdata_o`` is the last word written to A (``wdata_i`` at
                                an enabled edge with ``we_i``), if A was ever written
ram.other_write_keeps_word      two reads of A with no write to A between return the same
                                word: no write elsewhere, no read and no disabled clock
                                changes what A reads, written or not
ram.write_returns_old_word      in the clock after a write to A, ``rdata_o`` is the word
                                it replaced, the last one written before it (read before
                                write)
=============================== ==========================================================

These three tasks use k-induction, not pdr: ``[engines]`` is ``smtbmc bitwuzla``, with
``mode prove`` and ``depth 5``. The array stays a Yosys memory, an SMT array for the solver
(the script fails unless it finds it), and each property is made one-step inductive by
lemmas on the array's word at A, which the harness reads as ``u_ram.mem[watch_addr_q]``:
``l_written_word_in_array`` (once A is written, the array word at A is the last word written
to it), ``l_seen_word_in_array`` (that word is the one the last read of A returned) and
``l_read_word_on_output`` (after a read of A, ``rdata_o`` is that word). The lemmas are
assertions proved in the task with its property, never assumptions. A pass is an unbounded
proof; a failed induction (``UNKNOWN``), a counterexample or a time-out fails. The three tasks
took 7 s together (``sby -j 3``; 9 s with yices). ``make formal`` accepts only ``abc pdr`` in
prove mode, so it fails ``ram.sby`` on its engine line until its rule admits smtbmc in prove
mode. With pdr the array becomes 8,192 flops: ``read_last_written`` with its lemma timed out
at 180 s, and all three properties with all three lemmas in one task (the array passed whole
as a port, which also flattens it) at 300 s; k-induction on that flattened form passed but
took 3 minutes.

With the ``pstore`` proofs this gives the program store end to end. The RAM proof's ports
are the signals the ``pstore`` proof names (``pcalc_pstore.sv`` wires them to ``u_ram``
directly), and A is free, so the proof holds at every word the store addresses:

================ ============================ ============================================
RAM proof        ``pstore`` proof             joined
================ ============================ ============================================
``en_i``         ``ram_en``                   ``u_ram`` port connection
``we_i``         ``ram_we``                   ``u_ram`` port connection
``addr_i``       ``ram_addr``                 ``u_ram`` port connection
``wdata_i``      ``ram_wdata`` (host wdata)   ``u_ram`` port connection
``rdata_o``      ``ram_rdata``                ``u_ram`` port connection; ``fetch.instr``
                                              and ``host.rdata`` are ``ram_rdata``
A                ``store_word`` of a read,    A is free: every word at once
                 ``fetch.addr`` of a fetch
================ ============================ ============================================

- Writes: ``ram_write_allowed`` and ``allowed_write_lands`` make the edges with ``ram_we``
  exactly the allowed program-store writes, with ``ram_addr`` their word and ``ram_wdata``
  their ``wb_dat_i``; so the last word written to A through the port is the last word an
  allowed write stored at word A.
- Host read: ``read_returns_ram_word`` gives an ACK two clocks after the accepting edge,
  carrying ``ram_rdata`` of the clock after it, at which edge ``ram_en``, not ``ram_we``, and
  ``ram_addr`` equal to ``store_word``; ``read_last_written`` at A = ``store_word`` makes that
  word the last one written to A. End to end: **a program-store read's ACK carries, whole,
  the last word an allowed program-store write stored at its word**.
- Fetch: ``fetch_port_sequencer`` gives ``ram_en``, not ``ram_we`` and ``ram_addr`` equal to
  ``fetch.addr`` at every fetch edge, ``read_last_written`` at A = ``fetch.addr`` the word
  in the next clock, ``fetch_word_is_ram_word`` that this is ``fetch.instr``. End to end:
  **in the clock after a fetch edge, fetch.instr is the last word an allowed write stored at
  fetch.addr**.
- ``other_write_keeps_word`` adds the words no allowed write has stored yet: each reads the
  same (its power-up contents) at every read until one does; a refused write or a write to
  another word never changes it. The RAM has no reset and its proof no reset input, and
  ``ram_write_allowed`` is asserted in reset clocks too, so a word survives a reset.

What remains unproved: the RAM writes at an edge with ``en_i`` and ``we_i``, while the
``pstore`` properties name ``ram_we`` alone; that ``ram_we`` implies ``ram_en`` is read from
``pcalc_pstore.sv`` (``ram_we = host.req & host.we``, ``ram_en = host.req | fetch.en``), not
proved. The ``pstore`` proof checks nothing in its first clock (a reset clock), so the
statement covers the writes from its second clock on. The joining above is by hand: no one
proof runs the store and the array together. The ASAP7 macro behind ``PCALC_ASAP7_MACROS``
has no proof and no simulation model here; that it behaves as the behavioural model (one
port, read before write, output undefined after a disabled edge) is taken from the platform's
macro, not checked. What the sequencer does with ``fetch.instr`` in other clocks is the
sequencer's side (its output there is ``'x`` in simulation).

The three properties are written again as concurrent assertions for every address at once
in ``tests/checkers/pcalc_ram_formal_twins.sv`` (``a_ram_read_last_written``,
``a_ram_other_write_keeps_word``, ``a_ram_write_returns_old_word``), bound into
``pcalc_ram_256x32`` by ``pcalc_ram_formal_twins_bind.sv``, so every top-level test checks
them on the program store's RAM. The checker starts at time zero by the initial value of one
flag and no reset clears what it knows, as the RAM keeps its words through one.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

Each check added with the key-take checker, the run-control, program-store and RAM proofs and
the micro-program figures was seen to fail on a deliberate test bug: one RTL line changed in a
copy of the tree outside the repository (build folders left out), then the proof run with
its sby file in that copy, or the DIGITS = 12 top-level binary built there and run whole.
None of these is a switch in the product; the product's RTL is unchanged. "N of 35" counts
the DIGITS = 12 tests that failed. "On the RAM alone under random port inputs" is a
throwaway Verilator bench outside the repository: the copy's wrapper with the ``a_ram_*``
twins bound, built with the test builds' assertion and random-X flags and driven for 200,000
clocks with random enable, write and data at 32 addresses; the unmodified wrapper passes it.

.. list-table::
   :header-rows: 1
   :widths: 14 24 24 38

   * - file:line
     - old text
     - new text
     - what failed, and how
   * - ``rtl/pcalc_exec.sv:364``
     - ``assign key.take = x_valid_q && op_key;``
     - ``assign key.take = x_valid_q && (op_key || op_display);``
     - the key-take checker: ``a_take_is_key_instruction`` and
       ``a_key_register_holds_raised_key`` fire in 13 of 35 tests, every calculator test
       with a DUT among them; no other checker fires. With the checker's bind file removed
       from the copy, no calculator test fails (only the random-program tests, by KEY_AVAIL
       in the CSR): the display and the strobe count cannot see it
   * - ``rtl/pcalc_exec.sv:364``
     - ``assign key.take = x_valid_q && op_key;``
     - ``assign key.take = op_key;``
     - the key-take checker alone, the same two assertions, in 10 of 35 tests (a take from
       a stale KEY in X's operation register)
   * - ``rtl/pcalc_keypad.sv:152``
     - ``key_avail_q <= 1'b0;``
     - ``key_avail_q <= key_code_q == KEY_F;``
     - the clear key taken again and again, which changes nothing visible:
       ``a_key_register_holds_raised_key`` and ``a_calc_key_instruction_finds_key`` in 8 of
       35 tests (every calculator test with a DUT, the random run and step tests), with the
       keypad checker's ``a_take_clears``
   * - ``rtl/pcalc_useq.sv:225``
     - ``assign d_issue = d_valid_q && !d_fault && !stop_accept;``
     - ``assign d_issue = d_valid_q && !d_fault;``
     - ``runctl.x_running`` and ``runctl.issue_running`` fail with a counterexample (an
       instruction issued at the edge that accepts STOP); the other two tasks pass. In
       simulation the twins ``a_runctl_x_running`` and ``a_runctl_issue_running`` fire in
       6 of 35 tests, with the execute-stage twins and the sequencer checker
   * - ``rtl/pcalc_wb_slave.sv:71``
     - ``| (hit_pstore & ctrl.running)``
     - ``| (hit_pstore & ctrl.running & ~wb_we_i)``
     - ``pstore.write_running_err``, ``pstore.ram_write_allowed`` and
       ``pstore.fetch_port_sequencer`` fail with a counterexample; the other four pass. In
       simulation their twins and ``a_pstore_fetch_last_written`` fire in
       ``wishbone_err_cases`` and ``wishbone_cycle_abort``
   * - ``rtl/pcalc_wb_slave.sv:71``
     - ``| (hit_pstore & ctrl.running)``
     - ``| (hit_pstore & ctrl.running & wb_we_i)``
     - ``pstore.fetch_port_sequencer`` fails (a host read takes the RAM port at a fetch
       edge); the other six pass
   * - ``rtl/pcalc_wb_slave.sv:72``
     - ``| (hit_pstore & wb_we_i & (wb_sel_i != SEL_ALL))``
     - ``| (hit_pstore & wb_we_i & (wb_sel_i == 4'b0000))``
     - ``pstore.write_partial_err`` and ``pstore.ram_write_allowed`` fail; the other five
       pass
   * - ``rtl/pcalc_wb_slave.sv:79``
     - ``assign pstore.req = grant & hit_pstore;``
     - ``assign pstore.req = grant & hit_pstore & ~wb_we_i;``
     - ``pstore.allowed_write_lands`` fails; the other six pass
   * - ``rtl/pcalc_wb_slave.sv:161``
     - ``wb_ack_o <= (grant & ~grant_pstore_read) | (pstore_read_pending & wb_cyc_i);``
     - ``wb_ack_o <= grant | (pstore_read_pending & wb_cyc_i);``
     - ``pstore.read_returns_ram_word`` fails (an ACK one clock early); the other six pass
   * - ``rtl/pcalc_ram_256x32.sv:39``
     - ``rdata_o <= mem[addr_i];``
     - ``rdata_o <= mem[addr_i ^ 8'h01];``
     - inside the array, beyond the ``pstore`` proofs' reach: all seven ``pstore`` tasks
       pass. The twins ``a_pstore_read_last_written`` and ``a_pstore_fetch_last_written``
       fire, in 31 of 35 tests (with most other checks, as no program runs right). All three
       ``ram`` tasks fail with a counterexample: ``read_last_written`` and
       ``write_returns_old_word`` on the property at step 2, ``other_write_keeps_word`` on
       ``l_read_word_on_output`` at step 1 (with ``smtbmc --keep-going`` in the copy, on the
       property too, at step 3). On the RAM alone under random port inputs, all
       three ``a_ram_*`` twins fire
   * - ``rtl/pcalc_ram_256x32.sv:39``
     - ``rdata_o <= mem[addr_i];``
     - ``rdata_o <= we_i ? wdata_i : mem[addr_i];``
     - write first instead of read before write: ``ram.write_returns_old_word`` fails with a
       counterexample at step 2; the other two ``ram`` tasks pass (a read is unchanged).
       On the RAM alone under random port inputs, ``a_ram_write_returns_old_word`` alone
       fires. ``pstore`` and the top-level tests not run
   * - ``rtl/pcalc_ram_256x32.sv:37``
     - ``mem[addr_i] <= wdata_i;``
     - ``mem[addr_i ^ 8'h80] <= wdata_i;``
     - a write lands at the wrong address: all three ``ram`` tasks fail with a
       counterexample, each first on its lemma on the array word at A (step 1 or 2); with
       ``smtbmc --keep-going`` in the copy each property fails too (``read_last_written``
       and ``write_returns_old_word`` at step 2, ``other_write_keeps_word`` at step 3).
       On the RAM alone under random port inputs, all three ``a_ram_*`` twins fire.
       ``pstore`` and the top-level tests not run
   * - ``rtl/pcalc_useq.sv:333``
     - ``if (run_accept && ctrl.start) begin``
     - ``if (run_accept && ctrl.start && ctrl.step) begin``
     - START no longer empties the return stack: ``calc_trap_pc_and_stack`` fails after
       the START that follows a divide by zero ("return-stack depth reached by '9 x 9 =':
       expected 3, got 4"), ``ucode_conventions`` (deepest 2 for 1); 10 of 35 tests, the
       other calculator tests among them by the stack's maximum of 3
   * - ``rtl/pcalc_useq.sv:303``
     - ``if (d_issue) begin``
     - ``if (d_issue || d_fault) begin``
     - PC moves past a fault: ``calc_trap_pc_and_stack`` (PC 59, the chapter's 58) and
       ``ucode_conventions`` (3 and 93 expected); 10 of 35 tests, ``multiply_divide_programs``
       and ``every_fault`` among them

Coverage
--------

``make coverage`` (not part of ``make test``) rebuilds the tests above with Verilator's
``--coverage-line --coverage-user`` into ``build/coverage/``: the top-level binary at
DIGITS = 3, 12 and 16 (SCAN_DIV = 40, every bound checker), ``pcalc_alu`` at the same
widths and the scan bench, from the same sources, flags and seeds. It runs every test as
``make test`` does, merges the data with ``verilator_coverage`` (``merged.dat``, its lcov
form ``merged.info`` and annotated sources in ``annotated/``) and judges it with
``tests/coverage/cov_report.py``, which writes ``report.txt`` and prints one line::

   PASS coverage lines=NN.N% branches=NN.N% cover_points=H/T

or ``FAIL coverage ...`` with the misses as ``file:line``. It fails when RTL line or branch
coverage is under 90%, a cover point is not hit, a ``cover property`` in the cover-point
checker has no label (or a user point in the data matches no label), an expected run
(``COV_EXPECTED_RUNS`` in ``tests/coverage/test.mk``: the three top-level and three
arithmetic runs and one per scan unit test) left no exit code or exited non-zero, a run not
expected was recorded, or the data cannot be read.

What is counted: the files of ``rtl/files.f``. Each either has points, which are reported,
or is listed in the exclusions as ``file | no coverage points | reason`` (the package, the
nine interfaces, ``pcalc_alu_prefix.sv`` and ``pundit_calc.sv``: declarations, instances
and continuous assignments only); a file that is neither fails, as do a listed point-free
file that has points, and RTL points in a file not in the list. A line is one of ``verilator_coverage``'s lcov line
records (a statement line in a procedural block, hit when any point on it is); a branch is
one arm of an ``if``/``else``, a ``case`` item or a ``?:``, summed over instances, widths and
benches. Continuous assignments without ``?:`` carry no point, and toggle and expression
coverage are not measured. The ASAP7 macro branch of the RAM wrapper is not compiled in
simulation, so it has no points and needs no exclusion.

Exclusions are listed in ``tests/coverage/exclusions.txt``, one line each as ``file | text
on the source line | reason``, for code that cannot be reached by design. The report fails
on an entry that matches no point and on an excluded point that was hit. Apart from the
point-free files, the list is empty: no point needed one.

Cover points (``tests/checkers/pcalc_cover_points.sv``, bound into ``pundit_calc`` by
``pcalc_cover_bind.sv``) are ``cover property`` statements; their counts are read from the
coverage data, as Verilator's covergroup ``get_coverage()`` returns 0. The condition outcome
and the LC zero test come from the sequencer's own decode (``u_useq.cond_true``,
``u_useq.lc_zero_after``); everything else from the interfaces and ports.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - cover points
     - event
   * - ``c_op_*`` (25)
     - each data operation issued
   * - ``c_next_cont``, ``c_next_*_taken``, ``c_next_*_not_taken``, ``c_next_tw_*`` (14)
     - CONT issued; BR, CALL, RET, HALT and TRAP each with COND true and false (a taken TRAP is seen in D, as it never issues); TW exit on LC = 0, repeat, and go to TARGET
   * - ``c_cond_*`` (25)
     - ALWAYS true, each other condition true and false at an issued instruction whose NEXT is not CONT
   * - ``c_cause_*`` (5)
     - each halt cause bit rising: DONE, INVALID, DIV_ZERO, BAD_OPCODE, STOPPED
   * - ``c_stack_overflow``, ``c_stack_underflow``
     - a taken CALL with four entries, a taken RET with none
   * - ``c_cmd_*`` (4)
     - START, STEP, CONTINUE and STOP strobes reaching the sequencer
   * - ``c_reset_while_running``, ``c_irq``
     - reset while the sequencer runs; irq_o rising
   * - ``c_err_*`` (6)
     - ERR for an unmapped address, a reserved register-file word, a program-store write and read while running, a partial-select program-store write, a register-file write while running
   * - ``c_block_write``, ``c_block_read``, ``c_block_pstore_read``
     - a strobe held through an ACK and acknowledged after one wait state (write; register-file or CSR read) or two (program-store read)
   * - ``c_key_accepted``, ``c_key_overrun``, ``c_key_taken``, ``c_display_write``
     - key_valid_o; KEY_OVERRUN rising; a take of an available key; a display register write
   * - ``c_key_discarded``, ``c_key_accepted_before_start``, ``c_key_accepted_at_start``
     - START's discard of an available key; a key accepted at the edge before START's
       accepting edge (``key_valid_o`` in the discard's clock, dropped); a key accepted at
       that edge itself (``key_valid_o`` in the clock after it, kept)

Last run (``make coverage-calc VERILATOR_JOBS=2``, with START's discard, its checkers, twins
and the ``calc_start_key_*`` and ``keypad_discard`` tests: all three widths, all benches, 29
runs; 7 minutes from a clean coverage folder on a shared machine): lines 525/525 (100.0%),
branches 134/134 (100.0%), cover points 93/93, no exclusion, every run passed. The three
discard cover points are hit by the top-level tests: ``c_key_discarded`` 327 times,
``c_key_accepted_before_start`` and ``c_key_accepted_at_start`` 9 times each (the k = -1
and k = 0 runs of the three ``calc_start_key_*`` tests at the three widths).
Per file the line and branch figures are in ``report.txt``. Full coverage here says that
every statement and arm ran, not that every combination was checked; the checks themselves
are the tests' and the checkers'.

Each property was seen to fail on a planted one-line fault, one per run, in a copy of the RTL
kept outside the repository: the formal task with a counterexample, and its twin in a
DIGITS = 12 top-level build (named tests) with an assertion failure.

======================================== ==============================================
property                                 planted fault
======================================== ==============================================
wb_slave.ack_err_exclusive               ``wb_err_o`` also set by ``pstore_read_pending``
wb_slave.one_response                    ``wb_ack_o <= grant | pstore_read_pending``
                                         (a store read acknowledged twice)
wb_slave.response_needs_transfer         ``accept`` without ``wb_cyc_i``
wb_slave.response_in_time                no ERR for a refused write
(twin only: store read ACK)              ``pstore_read_pending`` never set
wb_slave.err_no_side_effect              ``rf.we`` from ``accept`` instead of ``grant``
useq.no_issue_halted                     D stays valid after a taken HALT
useq.no_issue_on_fault                   ``d_issue`` ignores ``d_fault``
useq.stack_count_max                     overflow tested at 5 entries instead of 4
useq.fault_halts                         ``run_end`` ignores ``d_fault``
keypad.rows_one_cold                     row 0 also driven with every other row
keypad.debounce_range                    the count holds at 0 instead of 1
keypad.key_valid_one_clock               ``key_valid_o`` while the count rests at 2
keypad.avail_falls_only_at_drop          KEY_AVAIL also cleared by the overrun clear
keypad.drop_keeps_only_new_key           the discard left out of KEY_AVAIL's clear
keypad.no_overrun_at_drop                the discard left out of the overrun rule
wb_slave.discard_is_start                the discard without RUNNING's gate (also:
                                         from any CSR write with bit 8, sel ignored)
display.com_one_cold                     two commons low at once
scan_tick.tick_not_consecutive_div16     tick loaded on count >= SCAN_DIV - 2
scan_tick.div_count_below_div16          tick loaded one count late
(twin only: classic master)              harness data flipped every clock of a write
======================================== ==============================================

Each fault planted for the four properties added with START's discard failed its own task
alone (the other keypad tasks passed), and in the DIGITS = 12 build (all 38 tests) its twin
fired: ``a_keypad_drop_keeps_only_new_key`` in 10 tests (calculator, random-program and
Wishbone tests, with the keypad and key-take checkers), ``a_keypad_avail_falls_only_at_drop``
in ``scan_top_keys`` and ``calc_directed``, ``a_keypad_no_overrun_at_drop`` in
``calc_start_key_over_unread`` alone (k = 0; no other top-level test accepts a key over an
unread one at START's edge), ``a_wb_discard_is_start`` in ``csr_command_rules`` and
``wishbone_cycle_abort`` (a START written while running), with the key-take checker's
``a_discard_is_start``.

Not covered: the proofs are per unit or per pair of units, not of the whole block; the
program-store proof stops at the RAM's port and joins the RAM proof by hand, and the ASAP7
macro behind the wrapper is not proved (see *RAM proof*); the execute-stage proof writes its
shadow from the unit's own write ports, so the values of results, SUBX's suppressed write
and "a fault commits nothing" are the simulation tests', and it runs at DIGITS 3, 4 and 12
only; the keypad and display proofs do not tie the tick to the divider; the ``wb_slave``
proofs alone take RUNNING free (``runctl`` and ``pstore`` tie it to the sequencer).

Mutants
-------

``make mutants`` (not part of ``make test``) checks that the tests catch real faults. Its
table, ``tests/mutants/mutants.tsv``, holds 30 one-line RTL faults. The runner applies each
one only to a copy of the tree in the build folder (``build/mutants/<id>/tree``), never to
the product's RTL, and runs the test the table names on that copy.

The lines were drawn once, on the RTL as of the table's creation, stratified by unit. Each
unit is one RTL file other than the package and the interfaces, except that the ALU's three
files are one unit; ``pundit_calc.sv`` holds only instances and has no candidate line.
``tests/mutants/run_mutants.py --candidates`` lists each unit's statement lines as control
(390: run control, decode, next-PC, counters, handshakes, ERR rules, debounce, resets) or
datapath (237: ALU cells, prefix tree, forwarding, registers, shifts, tables). The quota
rule, fixed before the draw and printed by ``--quotas``: per class, one fault for every unit
with candidates of that class, the rest of the 15 shared in proportion to the units'
candidate counts by largest remainder, ties to the unit whose name sorts first. That gives
every one of the 11 units with candidates at least one fault, 15 control and 15 datapath;
``shuf`` with the fixed random source ``pcalc-mutants-strata`` then draws each unit's lines
(the table's header gives the commands). An earlier unstratified draw left five units
without a mutant and was replaced by this one.

===================== ====================================================================
column                meaning
===================== ====================================================================
id                    ``cNN`` control, ``dNN`` datapath
file, line            the drawn line; its text must still match exactly
old, new              the whole line without its indent, before and after the fault
test                  ``test-alu`` (the make target), ``scan:NAME`` (the scan bench test
                      NAME) or ``top:NAME`` (the top-level binary at DIGITS = 12,
                      ``--test NAME``)
caught_by             the verdict that kills it: test comparison, checker assertion,
                      RTL assertion or watchdog
result                ``killed``, or ``equivalent`` or ``waived`` with the reason
===================== ====================================================================

The runner (``run_mutants.py``) first checks the table: every result is killed, equivalent
or waived, every equivalent or waived one has a reason, at most two are waived, and every
killed one names its mechanism. It runs every named test on an unmutated copy, which must
pass, then each mutant, six at a time with two compile jobs each. A mutant is killed only by
its named test's own verdict: a ``FAIL`` line whose failure is a comparison of the test
(test comparison) or a wait for a halt or a response that ran out (watchdog), or an
assertion message from a bound checker (checker assertion) or from an assertion written in
the RTL (RTL assertion). The simulator's own ``unique case`` check is no verdict of the
project's: a test that fails only because of it leaves the mutant alive. A build error, a
line that no longer matches, a missing test or a time-out (10 minutes) is a failure of the
set-up, never a kill. The observed mechanism must be the one the table records (the test's
own comparison first when several fire). An ``equivalent`` mutant must survive its test and
be proved equal by ``eqy`` at DIGITS = 3 and 16: a combinational unit at its ports, or the
whole of ``pundit_calc`` with its flip-flops matched by name. The target prints one
``PASS``/``FAIL mutants.<id>`` line each, then ``PASS mutants killed=K/30 waived=W
equivalent=E``, or ``FAIL mutants`` with the survivors, set-up failures and disagreements
with the table. Outcomes and every mechanism seen go to ``build/mutants/results.tsv``.

Results of the run recorded here:

==== ===================================== =================================== ================= ====================
id   fault                                 test                                caught by         result
==== ===================================== =================================== ================= ====================
c01  ADDX defines no carry                 ``test-alu``                        test comparison   killed
c02  SUB without carry-in one              ``test-alu``                        test comparison   killed
c03  segment outputs inverted              ``display_codes``                   test comparison   killed
c04  KEY never takes the key               ``scan_top_key_program``            test comparison   killed
c05  X loaded from the ALU by default      ``every_data_operation``            -                 equivalent (eqy)
c06  debounce counter resets to 0          ``keypad_accept_timing``            test comparison   killed
c07  row drive from the current count      ``keypad_row_follows_scan_count``   test comparison   killed (new test)
c08  RAM written on any host write         ``step_stop_continue``              test comparison   killed
c09  tick counter resets to SCAN_DIV-2     ``tick_div16``                      test comparison   killed
c10  first sync stage resets inverted      ``reset_in_operation``              -                 waived
c11  LC loaded with DIGITS - 1             ``every_counter_operation``         test comparison   killed
c12  counters update on a faulting D       ``every_fault``                     test comparison   killed
c13  x_last resets to 1                    ``reset_mid_program``               -                 waived
c14  register half bit tied to 0           ``regfile_host_port``               test comparison   killed
c15  program-store request without grant   ``wishbone_err_cases``              test comparison   killed
d01  SHR zero ignores the shifted-in digit ``test-alu``                        test comparison   killed
d02  non-BCD b check needs both bits       ``test-alu``                        test comparison   killed
d03  N flag tied to 0                      ``test-alu``                        test comparison   killed
d04  segment table returns blank           ``display_codes``                   test comparison   killed
d05  segments of the previous digit        ``display_codes``                   test comparison   killed
d06  X IMM register loads DC               ``scan_top_display``                test comparison   killed
d07  DSPS shows 0, not the sign            ``scan_top_display``                test comparison   killed
d08  SHLX/SHRX/SRD shift in 0, not X       ``every_data_operation``            test comparison   killed
d09  display ignores sign and mask         ``scan_top_display``                test comparison   killed
d10  key 12 coded B, not A                 ``keypad_every_key``                test comparison   killed
d11  key table returns code 0              ``keypad_every_key``                test comparison   killed
d12  RAM written on reads                  ``smoke_reset_and_run``             test comparison   killed
d13  host write skips digit 0              ``regfile_host_port``               test comparison   killed
d14  writes and misses return RF data      ``wishbone_err_cases``              test comparison   killed
d15  program-store read returns RF path    ``pstore_read_any_select``          test comparison   killed
==== ===================================== =================================== ================= ====================

Four mutants survived the first run. c07 (the row register loaded from the current scan
count, so ``kp_row_o`` moves one clock late) changes no key: keys are still read inside the
settling window. ``keypad_row_follows_scan_count`` (``tests/top/test_keypad_row_drive.cpp``)
checks from the specification's keypad section and reset state that, with every key
released, ``kp_row_o`` shows the row of the scan count in every clock over two full scans.
d06 survived ``every_data_operation``, which puts no IMM in X; the IMM register is read only
as the DSPD blank mask, which ``scan_top_display`` checks, so the table names that test. c05
is a true equivalent: every operation that leaves "X from the ALU" clear drives the ALU with
an operation whose X output is its X input, which is the X register, so X is rewritten with
itself; ``eqy`` proves ``pcalc_exec`` equal with its flip-flops matched by name. Two are
waived, each with its reason in the table: c13 (the X-last flag's reset value) is never read,
because the flag is reloaded at every clock out of reset and read only with X valid, which
resets to 0; c10 (the synchronizer's first stage reset inverted) reaches ``q_o`` only in the
first clock after reset, long before the first tick at which the keypad reads it, and the
specification gives no clock-level synchronizer behaviour to test against.
