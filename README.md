# pundit-calc

A replacement logic die for old desk and handheld calculators, in synthesizable
SystemVerilog: a BCD adder/subtractor with digit-level carry lookahead, a micro-programmed
sequencer (256-word store, one instruction issued per clock, branches on carry, zero and
sign with no bubble), an eight-word register file, a 4x4 keypad scanner with debounce, a
four-digit seven-segment display scanner and a 32-bit Wishbone B4 classic host port.
Target: ASAP7, one 400 MHz clock.

The specification is in `doc/` (reStructuredText; start at `doc/index.rst`). The
reference documents it cites are the *VHDL circuit listings: adder, multiplier, divider,
keyboard scan and display circuits*; they are not part of this repository.

## What works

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
  168), divide 44, 152 and 200 (limits 12*DIGITS+8 = 44, 152, 200).
- The calculator program (`ucode/calc.hex`, 98 words, one image for DIGITS 3 to 16) runs
  the keypad, the arithmetic and the display with no host action between keys, as
  `doc/calculator.rst` specifies: three-digit signed numbers, chained operations,
  repeated equals, an error pattern for results beyond 999 and for divide by zero (then
  a DIV_ZERO halt). `make test-top` presses keys with bounce through the ports and checks
  every display against a model of the specification; worst key to new display 80
  clocks at DIGITS 3 and 120 at 12 and 16 (SCAN_DIV 40: two and three scan ticks).
- Each display digit is lit for exactly SCAN_DIV clocks, and a press held past 61 ticks
  gives exactly one key (`make test-scan` prints the measured figures).
- Faults halt with their own cause and nothing committed: non-BCD operand (INVALID),
  undefined encoding (BAD_OPCODE), taken TRAP (DIV_ZERO). Wishbone ERR answers every
  refused access with no side effect; a master that drops CYC gets no response after it
  (a pending program-store read is cancelled).
- `make coverage`: 100% of the RTL's Verilator line and branch points (526 lines, 134
  branches, no point excluded; the package, interfaces, prefix tree and top level have no
  points) and all 90 cover points of the test plan.
- `make formal`: 29 unbounded SymbiYosys proofs of control properties of the Wishbone
  slave, sequencer, keypad, display and scan tick (among them, decoded from the
  instruction word alone, that no undefined encoding, non-BCD immediate or operand
  flagged non-BCD ever issues), each
  also a concurrent assertion in every Verilator test build.
- `make pnr` (outside the per-landing checks) routes the block at DIGITS = 16 on ASAP7
  with 0 DRC violations and positive setup (+547 ps, slow corner) and hold (+47 ps, fast
  corner) slack at 400 MHz; `make gls` (also outside them) runs its synthesized netlist
  in Icarus from X: every control output is known after reset, and multiplies and ERR
  cases over Wishbone give the expected results.
- `make mutants`: 30 one-line RTL faults drawn across every unit, each applied to a copy
  of the tree: 27 killed by their tests, one proved equivalent with eqy, two waived with
  their reasons in `tests/mutants/mutants.tsv`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, one module per file; `rtl/files.f` is the file list |
| `doc/` | the specification |
| `tests/alu/`, `tests/scan/`, `tests/top/`, `tests/random/` | unit and top-level tests (C++ with Verilator) |
| `tests/model/` | C++ reference models: arithmetic, sequencer, scan timing; keypad plant, display capture |
| `tests/checkers/` | bound SVA checker modules and their bind files (test builds only) |
| `tests/cases/` | vector files and the script that writes them, checked against Python's `decimal` |
| `ucode/` | micro-programs (sources, the assembler and the assembled images it generates) |
| `flow/` | ASAP7 flow settings and constraints (`make pnr`), the ALU depth report (`make alu-depth`) |
| `lint/` | Verilator lint waivers, each with its reason |

## Test command

    make lint test elab coverage formal mutants

- `lint`: Verilator `-Wall` and slang on the whole design and checkers at DIGITS 3, 12
  and 16, and Verible's format check.
- `test`: `test-alu`, `test-seq-model`, `test-scan`, `test-top`, all with assertions on and
  from random initial state on named seeds.
- `elab`: Yosys (`read_slang`) elaborates `pundit_calc` at the three widths and finds no
  latch, combinational loop, undriven or multiply driven net.
- `coverage`, `formal`, `mutants`: as listed under "What works"; each fails on any miss,
  unparsed report, undecided proof or surviving mutant.

`.ci/run` runs the command above and ends with a `N passed, N failed` line. Tools used:
Verilator 5.052 (with `verilator_coverage`), Yosys with `read_slang`, SymbiYosys with
abc pdr, eqy, slang, Verible, g++, GNU make and Python 3 (its standard library only).
Outside the per-landing checks: `make pnr` (OpenROAD flow scripts in `$FLOW_HOME`), then
`make gls` (Icarus on the flow's netlist), and `make alu-depth`.

## Known issues

- Program-store reads take two wait states, not one: `wb_dat_o` comes from a flop and the
  one-port RAM returns data the clock after its address.
- Coverage counts Verilator's line and branch points only (statements in procedural
  blocks and the arms of if, case and ?:); continuous assignments without a ?: and toggle
  or expression coverage are not measured.
- The formal proofs are per unit: the program store, execute stage, register file and
  arithmetic unit have none, and the tick and RUNNING are free inputs in the proofs of the
  units they feed.
- The keypad plant is ideal: ghost keys of the switch matrix and synchronizer
  metastability are not modelled.
