# pundit-calc

A family of logic blocks for old desk, handheld and printing calculators, in synthesizable
SystemVerilog on ASAP7 at one 400 MHz clock.

- **pundit_calc, version 1.0**: a replacement logic die. A BCD adder/subtractor with
  digit-level carry lookahead, a micro-programmed sequencer (256-word store, one
  instruction issued per clock, branches on carry, zero and sign with no bubble), an
  eight-word register file, a 4x4 keypad scanner with debounce, a four-digit
  seven-segment display scanner, a 32-bit Wishbone B4 classic host port, and the shipped
  micro-programs: multiply, divide and the calculator itself.
- Companion blocks, each usable alone with its own top, file list, chapter, tests and
  flow settings: **pundit_norm** (decimal scientific-notation normalizer with rounding),
  **pundit_vfd** (vacuum-fluorescent grid and anode driver), **pundit_kam** (keep-alive
  constant memory with power-on clear and SEC-DED) and **pundit_drum** (print-drum timing
  sequencer).

The specification is in `doc/` (reStructuredText; start at `doc/index.rst`), one chapter
per companion block and `doc/family.rst` for what they share. The reference documents it
cites are the *VHDL circuit listings: adder, multiplier, divider, keyboard scan and display
circuits*; they are not part of this repository.

## pundit_calc 1.0: what the release contains and what works

- `pundit_calc` builds at DIGITS 3, 12 and 16 with every unit driving its final ports:
  Wishbone slave, program store, sequencer, execute stage with the arithmetic unit,
  register file, scan tick, keypad and display scanners.
- The arithmetic unit gives every add, subtract, complement and shift in one clock at
  DIGITS = 16 (the dependent-chain test measures N + 2 clocks for N instructions from
  START to irq_o, `make test-top`), in the listings' result format, with true decimal
  results for negative multiples of ten (see `doc/alu.rst`).
- The sequencer issues one instruction per clock with no bubble on taken branches, and
  the shipped multiply and divide subroutines in `ucode/` meet their budgets run from
  their standalone images (START to halt). Worst cases seen by `make test-top`:
  multiply 36, 126 and 166 cycles at DIGITS 3, 12 and 16 (limits 10*DIGITS+8 = 38, 128,
  168), divide 44, 152 and 200 (limits 12*DIGITS+8 = 44, 152, 200). Calling conventions
  are in `doc/ucode.rst`.
- The calculator program (`ucode/calc.hex`, 98 words, one image for every DIGITS) runs
  the keypad, the arithmetic and the display with no host action between keys, as
  `doc/calculator.rst` specifies: three-digit signed numbers, chained operations,
  repeated equals, an error pattern for results beyond 999 and for divide by zero (then
  a DIV_ZERO halt). `make test-top` presses keys with bounce through the ports at
  DIGITS 3, 12 and 16 and checks every display against a model of the specification;
  worst time from an accepted key to the new display 80 clocks at DIGITS 3 and 120 at 12
  and 16 (SCAN_DIV 40: two and three scan ticks).
- Each display digit is lit for exactly SCAN_DIV clocks, and a press held past 61 ticks
  gives exactly one key (`make test-scan` prints the measured figures).
- Faults halt with their own cause and nothing committed: non-BCD operand (INVALID),
  undefined encoding (BAD_OPCODE), taken TRAP (DIV_ZERO). Wishbone ERR answers every
  refused access with no side effect; a master that drops CYC gets no response in a
  clock after it (a pending program-store read is cancelled).
- `make coverage`: 100% of the RTL's Verilator line and branch points (525 lines, 134
  branches, no point excluded; the package, interfaces, prefix tree and top level have no
  points) and all 90 cover points of the test plan.
- `make formal`: 86 unbounded SymbiYosys proofs (abc pdr): control properties of the
  Wishbone slave (cycle abort included), sequencer, keypad, display and scan tick; the
  arithmetic unit's equivalence with a ripple-carry reference written from the listings,
  at DIGITS 3 and 16; the execute stage and register file's operand forwarding and host
  writes at DIGITS 3, 4 and 12. Each property is also a concurrent assertion in every
  top-level Verilator test build.
- `make mutants`: 30 one-line RTL faults drawn once across every unit (at least one in
  each), each applied to a copy of the tree: 27 killed by their tests, one proved
  equivalent with eqy, two waived with their reasons in `tests/mutants/mutants.tsv`.
- `make pnr` (outside the per-landing checks) on the released RTL routes the block at
  DIGITS = 16 on ASAP7 with 0 DRC violations and positive setup (+540 ps, slow corner)
  and hold (+46 ps, fast corner) slack at 400 MHz, 11,851 cells; `make gls` (also
  outside them) runs that run's synthesized netlist in Icarus from X: every control
  output is known after reset, and multiplies and ERR cases over Wishbone give the
  expected results (`doc/physical.rst`).

## Companion blocks: what works

Each has its own top (`rtl/<block>/pundit_<block>.sv`), file list (`rtl/<block>/files.f`),
chapter (`doc/<block>.rst`), tests (`tests/<block>/`) and flow settings
(`flow/<block>/`). `make lint test elab` covers all of them; `make coverage`, `make
formal` and `make mutants` cover pundit_calc only, as the companion blocks are not yet
released.

- **pundit_norm** (`make test-norm`): SCI, ENG and FIX formats, five rounding modes,
  overflow, underflow, invalid, zero and FIX fallback flags, at one result per clock
  with a latency of 4 clocks and no bubble under back-pressure (measured at five
  parameter sets, IN_DIGITS 4 to 32). Vectors checked against Python's `decimal`, a C++
  model, random operands and handshakes on named seeds. `make pnr-norm` at IN_DIGITS 32
  / OUT_DIGITS 16: +1330 ps setup (WC), +49.6 ps hold (BC), 0 DRC, 5,834 cells.
- **pundit_vfd** (`make test-vfd`): two-bank display memory swapped at a frame boundary,
  grid scanner with blanking and at least 64 brightness steps, character decoder with
  leading-zero blanking, filament drive with dead time; every on-time, blanking, frame
  period and filament figure exact to the clock against a tube capture and a reference
  model at GRIDS 2, 12 and 16. `make pnr-vfd` at GRIDS 16: +1099 ps setup (WC), +45 ps
  hold (BC), 0 DRC, 6,222 cells.
- **pundit_kam** (`make test-kam`): WORDS x 72-bit storage behind its wrapper with
  Hsiao (72,64) SEC-DED, cold-start clear in WORDS + 2 clocks, warm-start check in
  WORDS + 1 (single-bit errors corrected in place and counted; an uncorrectable word or a
  bad signature clears the memory and sets MEMORY_LOST), 64-bit words as two Wishbone
  words with no torn commit, background scrub, error injection, and writes locked a
  grace time after power fail, exact to the clock; checked against a model with its own
  encoder at WORDS 8, 32 and 64. `make pnr-kam` at WORDS 64: +143 ps setup (WC), +50 ps
  hold (BC), 0 DRC, 27,717 cells.
- **pundit_drum** (`make test-drum`): two-bank line buffer, synchronizer and glitch
  filter on each sensor, position tracker with the count checked every revolution,
  hammer scheduler that keeps at most MAX_SIMUL pulse timers busy, exact delay and
  on-time per column, colour, feed and motor sequencing, STALL and SYNC errors; checked
  against a drum plant (speed, jitter, bounce, glitches, stalls, missing and extra
  pulses) and a reference model at COLUMNS 1, 16 and 24. Measured: one line per
  revolution (1.00) when the feed time fits before the next reset pulse, 0.50 when it is
  one clock longer. `make pnr-drum` at COLUMNS 24: +836 ps setup (WC), +46 ps hold (BC),
  0 DRC, 10,475 cells.

## Layout

| folder | contents |
|---|---|
| `rtl/` | pundit_calc's RTL, one module per file; `rtl/files.f` is its file list |
| `rtl/common/` | cells the companion blocks share (Wishbone front end, glitch filter) |
| `rtl/norm/`, `rtl/vfd/`, `rtl/kam/`, `rtl/drum/` | each companion block's RTL, file list and lint/elab make fragment |
| `ucode/` | the shipped micro-programs: sources, the assembler and the assembled images it generates |
| `doc/` | the specification |
| `tests/alu/`, `tests/scan/`, `tests/top/`, `tests/random/` | pundit_calc's unit and top-level tests (C++ with Verilator) |
| `tests/model/` | pundit_calc's C++ reference models: arithmetic, sequencer, scan timing, calculator; keypad plant, display capture |
| `tests/checkers/` | pundit_calc's bound SVA checker modules and their bind files (test builds only) |
| `tests/norm/`, `tests/vfd/`, `tests/kam/`, `tests/drum/` | each companion block's models, tests and bound checkers |
| `tests/common/` | what the companion benches share: test runner, Wishbone bus model, the front end's checker |
| `tests/cases/` | vector files and key sequences the project writes, with their generators |
| `tests/formal/`, `tests/coverage/`, `tests/mutants/` | pundit_calc's proofs, coverage report and mutant table |
| `flow/` | ASAP7 flow settings and constraints: `make pnr` (pundit_calc), `make pnr-<block>`, `make gls`, `make alu-depth` |
| `lint/` | Verilator lint waivers, each with its reason |

## Test command

    make lint test elab coverage formal mutants

- `lint`: Verilator `-Wall` and slang on pundit_calc and its checkers at DIGITS 3, 12
  and 16 and on each companion block and its checkers at three parameter sets, and
  Verible's format check.
- `test`: `test-alu`, `test-seq-model`, `test-scan`, `test-top` (pundit_calc) and
  `test-norm`, `test-vfd`, `test-kam`, `test-drum`, all with assertions on and from
  random initial state on named seeds.
- `elab`: Yosys (`read_slang`) elaborates every block at the same parameter sets and
  finds no latch, combinational loop, undriven or multiply driven net.
- `coverage`, `formal`, `mutants`: pundit_calc, as listed above; each fails on any miss,
  unparsed report, undecided proof or surviving mutant.

`.ci/run` runs the command above and ends with a `N passed, N failed` line. Tools used:
Verilator 5.052 (with `verilator_coverage`), Yosys with `read_slang`, SymbiYosys with
abc pdr, eqy, slang, Verible, g++, GNU make and Python 3 (its standard library only).
Outside the per-landing checks: `make pnr` and `make pnr-<block>` (OpenROAD flow scripts
in `$FLOW_HOME`), `make gls` (Icarus on pundit_calc's netlist), and `make alu-depth`.

## Known issues

pundit_calc:

- Program-store reads take two wait states, not one: `wb_dat_o` comes from a flop and the
  one-port RAM returns data the clock after its address.
- Coverage counts Verilator's line and branch points only (statements in procedural
  blocks and the arms of if, case and ?:); continuous assignments without a ?: and toggle
  or expression coverage are not measured.
- The formal proofs are per unit: the program store has none; the execute-stage proof
  takes results from the unit's own write ports (their values are the simulation tests'),
  runs at DIGITS 3, 4 and 12, and assumes, without a proof, that RUNNING stays high while
  an instruction is in X (its twin asserts it in simulation); the tick and RUNNING are
  free inputs in the proofs of the units they feed.
- The calculator is tested at DIGITS 3, 12 and 16 and SCAN_DIV 40 only; the test counts
  key strobes, not the program's key takes, so a key taken twice whose second take
  changes nothing visible would pass.
- The divide meets its budget with no cycle to spare at every DIGITS (200 of 200 at 16).
- The keypad plant is ideal: ghost keys of the switch matrix and synchronizer
  metastability are not modelled.

Companion blocks:

- No coverage, proofs, mutants or gate-level simulation yet (they join at each block's
  release).
- pundit_norm: no tests of the leaf units on their own (the top-level tests reach them
  through the stages); FIX clamps decimals to OUT_DIGITS - 1, so a request for more
  decimals falls back to SCI.
- pundit_vfd: bank swaps at every clock of a frame are tested at GRIDS 2; at 12 and 16,
  every clock of the first and last slot and 64 random clocks.
- pundit_kam: an uncorrectable host read answers ERR and also sets a cause and a
  counter, as the block's rules require, unlike the family's "ERR has no side effect"; a
  stored word of all zeros decodes as valid, so only the signature catches storage stuck
  at zero.
- pundit_kam: the setup margin at WORDS 64 is thin (+143 ps of 2500 ps, `make
  pnr-kam`): the worst path runs from the address through the 65-entry read mux and the
  decoder to the write-back enable.
- pundit_drum: an extra timing pulse in the middle of a line shifts every later
  position; the line can finish misprinted, with LINE_DONE, before the count check at
  the next reset pulse reports SYNC. What a QUEUE accepted at the same edge as a STOP's
  flush does is not stated in the chapter and not tested.
