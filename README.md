# pundit-calc

A family of logic blocks for old desk, handheld and printing calculators, in synthesizable
SystemVerilog on ASAP7 at one 400 MHz clock.

- **pundit_calc, version 1.1**: a replacement logic die. A BCD adder/subtractor with
  digit-level carry lookahead, a micro-programmed sequencer (256-word store, one
  instruction issued per clock, branches on carry, zero and sign with no bubble), an
  eight-word register file, a 4x4 keypad scanner with debounce, a four-digit
  seven-segment display scanner, a 32-bit Wishbone B4 classic host port, and the shipped
  micro-programs: multiply, divide and the calculator itself.
- Companion blocks, each usable alone with its own top, file list, chapter, tests and
  flow settings. Released: **pundit_norm** 1.0 (decimal scientific-notation
  normalizer with rounding), **pundit_vfd** 1.0 (vacuum-fluorescent grid and anode
  driver) and **pundit_drum** 1.1 (print-drum timing sequencer). Every release check, the
  layout included, run on its current RTL: **pundit_kam** (keep-alive constant memory with
  power-on clear and SEC-DED). Not yet released: **pundit_boot** (SPI
  NOR flash boot loader and flash controller, so the die runs with no host).

The specification is in `doc/` (reStructuredText; start at `doc/index.rst`), one chapter
per companion block and `doc/family.rst` for what they share. The reference documents it
cites are the *VHDL circuit listings: adder, multiplier, divider, keyboard scan and display
circuits*; they are not part of this repository.

## pundit_calc 1.1: what the release contains and what works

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
  and 16 (SCAN_DIV 40: two and three scan ticks); a SCAN_DIV 3686 build at DIGITS 12
  runs two directed sequences (21 keys) at the real scan rate, worst one tick. A bound
  checker in every top-level build follows each key the keypad raises to the one KEY
  instruction that takes it (or to START's accepting edge, which drops a key accepted
  while halted), and fails on a key taken twice, lost, or taken without being raised. A
  key accepted at each offset from 2 clocks before to 3 after START's accepting edge is
  dropped when it comes before the edge and processed from the edge on, after a STOP, after
  a DIV_ZERO halt and over an unread key (`make test-top`). The shipped programs'
  TRAP PCs and return-stack depths of `doc/ucode.rst` are checked by a test.
- Each display digit is lit for exactly SCAN_DIV clocks, and a press held past 61 ticks
  gives exactly one key (`make test-scan` prints the measured figures).
- Faults halt with their own cause and nothing committed: non-BCD operand (INVALID),
  undefined encoding (BAD_OPCODE), taken TRAP (DIV_ZERO). Wishbone ERR answers every
  refused access with no side effect; a master that drops CYC gets no response in a
  clock after it (a pending program-store read is cancelled).
- `make coverage-calc`: 100% of the RTL's Verilator line and branch points (525 lines, 134
  branches, no point excluded; the package, interfaces, prefix tree and top level have no
  points) and all 93 cover points of the test plan.
- `make formal-calc`: 104 unbounded SymbiYosys proofs: control properties of the
  Wishbone slave (cycle abort included, and START's key drop exactly at an accepted
  START), sequencer, keypad (KEY_AVAIL falls only at a take, START's drop or reset),
  display and scan tick; the
  arithmetic unit's equivalence with a ripple-carry reference written from the listings,
  at DIGITS 3 and 16; the execute stage and register file's operand forwarding and host
  writes at DIGITS 3, 4 and 12; run control (the sequencer with the Wishbone slave's
  START and STOP), which proves the execute proof's assumptions, RUNNING high while X
  holds an instruction among them; the program store with the slave and the sequencer at
  the RAM's port (refused writes never reach it, a read's ACK carries the word the RAM
  read, a host read never takes the port from a fetch); and the RAM wrapper's model (a
  read returns the last word written to its address). All use abc pdr but the RAM
  model's three, which use k-induction (smtbmc with bitwuzla) on the array. Each
  property is also a concurrent assertion in every top-level Verilator test build.
- `make mutants-calc`: 30 one-line RTL faults drawn once across every unit (at least one in
  each), each applied to a copy of the tree: 27 killed by their tests, one proved
  equivalent with eqy, two waived with their reasons in `tests/mutants/mutants.tsv`.
- `make pnr` (outside the per-landing checks) on this RTL routes the block at DIGITS = 16
  on ASAP7 at 400 MHz: +454.8 ps setup (WC), +2.2 ps hold (BC; the worst path is
  `wb_we_i` to the program-store macro's write enable, which the port `-min` delays
  expose), 0 DRC, every net routed (11,801), 11,766 cells synthesized and 12,567 laid out;
  `make gls` (also outside them) runs that run's synthesized netlist in Icarus from X:
  every control output is known after reset, and multiplies and ERR cases over Wishbone
  give the expected results (`doc/physical.rst`).

## Companion blocks

Each has its own top (`rtl/<block>/pundit_<block>.sv`), file list (`rtl/<block>/files.f`),
chapter (`doc/<block>.rst`), tests (`tests/<block>/`) and flow settings (`flow/<block>/`).
`make lint test elab` covers all of them. `make coverage`, `make formal` and `make mutants`
cover pundit_calc, pundit_norm, pundit_vfd, pundit_kam and pundit_drum (targets
`coverage-<block>`, `formal-<block>`, `mutants-<block>` run one block); pundit_boot is
not yet released and is covered by lint, test and elab only. `make pnr-<block>` and
`make gls-<block>` run outside the per-landing checks.

### pundit_norm 1.0 (`doc/norm.rst`)

- SCI, ENG and FIX formats, five rounding modes, overflow, underflow, invalid, zero and
  FIX-fallback flags; one result per clock, latency 4 clocks, no bubble under
  back-pressure (measured at five parameter sets, IN_DIGITS 4 to 32). `make test-norm`:
  vectors checked against Python's `decimal`, a C++ model, random operands and handshakes
  on named seeds.
- `make coverage-norm`: 100% of lines (222) and branches (60), all 85 cover points of the
  test plan.
- `make formal-norm`: 45 unbounded proofs (abc pdr): the leading-zero count, shifter with
  its sticky digit, rounding decision and incrementer equal to references written from
  the chapter, at both ends of the parameter ranges; the stream rules on the whole top
  (nothing lost, duplicated or reordered, ready and valid from flops, full throughput,
  capacity 6, results held until taken, latency 4). Each is also a concurrent assertion
  in every test build.
- `make mutants-norm`: 30 of 30 one-line faults killed, none waived.
- `make pnr-norm` at IN_DIGITS 32 / OUT_DIGITS 16, with the port -min delays: +1182.6 ps
  setup (WC), +14.5 ps hold (BC), 0 DRC, 5,494 cells synthesized and 6,949 laid out, every
  net routed (6,685). `make gls-norm` on that run's synthesized netlist: from X in Icarus,
  every output known after reset, 1,626 vectors with 0 mismatches.

### pundit_kam, every release check run, the layout included (`doc/kam.rst`)

- WORDS x 72-bit storage behind its wrapper, Hsiao (72,64) SEC-DED with the check byte
  stored XORed with 0xAA and the entry index folded in, so an all-zero entry, an all-one
  entry and a read of the wrong entry are each uncorrectable; a registered read port
  between storage and decoder (memory-window reads take two wait states, every other
  transfer one); cold-start clear and warm-start check in WORDS + 2 clocks (a failed check
  2 WORDS + 4); 64-bit words as two Wishbone words with no torn commit; background scrub;
  error injection; writes locked a grace time after power fail. `make test-kam` checks
  every clock against a model with its own encoder at WORDS 8, 32 and 64, plants
  all-zero, all-one and swapped entries (caught by the check, the scrubber and a host
  read), and runs six named random streams of which about two thirds are accepted reads
  and commits.
- `make coverage-kam`: 100% of lines (320), 98.9% of branches (93 of 94), all 49 cover
  points.
- `make formal-kam`: 19 unbounded proofs (abc pdr) of the chapter's ten properties on the
  whole top, data and storage at full width: all ten at WORDS 8, nine at WORDS 64. Each
  is also a concurrent assertion in every test build.
- `make mutants-kam`: 30 of 30 one-line faults killed (28 by the tests' comparisons, 2 by
  bound checkers), none waived.
- `make gls-kam`: the synthesized WORDS 64 netlist from X in Icarus: every output known
  out of reset, the cold-start clear, 64-bit commits read back with two wait states, a
  warm start keeping them.
- `make pnr-kam` at WORDS 64 on this RTL, with the port -min delays: +380.3 ps setup (WC),
  +50.6 ps hold (BC), 0 DRC, every net routed (27,585), 28,696 cells synthesized and
  29,253 laid out; the netlist of that run passes `make gls-kam`. The RTL before the read
  register, before the port -min delays, gave +143 ps, +50 ps and 27,717 cells.

### pundit_drum 1.1 (`doc/drum.rst`)

- Two-bank line buffer, synchronizer and glitch filter on each sensor, position tracker,
  hammer scheduler keeping at most MAX_SIMUL pulse timers busy, exact delay and on-time
  per column, colour, feed and motor sequencing, STALL. SYNC faults are found when they
  happen: a pulse numbered past the last position, an interval below MIN_INTERVAL, or
  MAX_INTERVAL clocks without a pulse, besides the count at the reset pulse; a line cut
  off in PRINT has every hammer off two clocks after the fault, never reports LINE_DONE,
  and is struck again whole from the first reset pulse that closes a counted,
  interval-checked revolution after resynchronizing, so queued lines keep their order. No
  line struck from a wrongly numbered or extra timing pulse reports LINE_DONE (one fault
  in an interval): a line ends only once MIN_INTERVAL clocks have passed since its last
  timing pulse, printing starts only from such a counted revolution (never from the reset
  pulse that synchronizes), and START is refused while MAX_INTERVAL >= 2 x MIN_INTERVAL,
  the reset values included. A QUEUE in a clock in which the sequencer stops is refused.
  `make
  test-drum` checks every clock against a drum plant and a model at COLUMNS 1, 16 and 24,
  places each fault kind at the start, middle and end of a line, and prints 300 random
  lines per seed with queues, STOPs, restarts and faults; four directed cases strike a
  line from a missing mark with the interval checks off (now refused at START), from an
  extra pulse, from a spurious first reset pulse and from a motor start just before the
  reset pulse with mark 0 missing, and see no LINE_DONE for it. Measured: one line per
  revolution (1.00) when the feed fits before the next reset pulse, 0.50 when it is one
  clock longer.
- `make coverage-drum`: 100% of lines (423) and branches (148), all 107 cover points.
- `make formal-drum`: 14 unbounded proofs (abc pdr) on the whole top at COLUMNS 4: busy
  timers never above MAX_SIMUL, every pulse exactly ON_TIME and DELAY after its edge,
  no hammer outside PRINT, every output 0 after a stall, STOP or reset, no queued line
  lost or printed twice, and more; each also a concurrent assertion in every test build.
- `make mutants-drum`: 30 faults: 26 killed, 2 proved equivalent with eqy, 2 waived with
  their reasons in `tests/drum/mutants.tsv`.
- `make gls-drum`: the synthesized COLUMNS 24 netlist from X in Icarus: every hammer,
  motor, colour and feed output 0 out of reset, START refused with the reset interval
  pair, a line struck on the chapter's clocks and ended at E + MIN_INTERVAL.
- `make pnr-drum` at COLUMNS 24 on this RTL: +784.7 ps setup (WC), +19.8 ps hold (BC), 0
  DRC, every net routed (10,696), 11,012 cells synthesized and 11,371 laid out; the netlist
  of that run passes `make gls-drum`.

### pundit_vfd 1.0 (`doc/vfd.rst`)

- Two-bank display memory swapped at a frame boundary, grid scanner with blanking and at
  least 64 brightness steps, character decoder with leading-zero blanking, filament drive
  with dead time; every on-time, blanking, frame period and filament figure exact to the
  clock against a tube capture and a reference model at GRIDS 2, 12 and 16 (`make
  test-vfd`).
- `make coverage-vfd`: 100% of lines (273), 98.8% of branches (79 of 80), all 36 cover
  points.
- `make formal-vfd`: 124 unbounded proofs (abc pdr): a bank swap happens only, and
  exactly, at the first frame boundary after the SWAP, whatever clock it was accepted in,
  and a frame shows one bank, at GRIDS 2, 12 and 16 with the bus free; at most one grid
  on, anodes changing only with every grid off, the filament legs never high together,
  the register rules; each also a concurrent assertion in every test build.
- `make mutants-vfd`: 30 of 30 one-line faults killed, none waived.
- `make pnr-vfd` at GRIDS 16, with the port -min delays: +1092.2 ps setup (WC), +12.0 ps
  hold (BC), 0 DRC, 6,064 cells synthesized and 6,400 laid out, every net routed (6,021).
  `make gls-vfd` passes on that run's synthesized netlist (every grid, anode and filament
  output 0 out of reset, a frame checked at the ports).

### pundit_boot, not yet released (`doc/boot.rst`)

- At reset release with the boot strap set it reads a boot image from a serial NOR flash
  in one continuous FAST READ (single line, 0x0B) or Quad Output Fast Read (0x6B), checks
  the magic, header and record lengths, writes the records over its Wishbone master as
  the words arrive, checks the CRC-32 and only then writes the launch word (for
  pundit_calc, START), retrying the whole boot on a CRC mismatch; every error has its own
  cause and writes no launch word. After boot its Wishbone slave gives the host status
  and the flash commands (JEDEC ID, status, write enable, page program from a 256-byte
  buffer, sector erase, read into the buffer, REBOOT), polling the busy bit itself.
- `ucode/pboot_image.py` builds a flash image from assembled images;
  `tests/cases/boot/calc_boot.hex` is its output for the calculator program.
- `make test-boot`: a flash model with mode 0 timing checks, a Wishbone slave model with
  random waits, ERR and silence, and a model of the chapter, at two parameter sets; every
  error cause, reset in the middle of a boot, and a failed boot followed at once by a
  REBOOT or a command. Boot time equals the chapter's formula with no SCK pause inside the
  image: for the calculator image 27,224 and 7,064 clocks single and quad at the default
  DIV (50 MHz SCK), 6,827 and 1,787 at DIV 0. A system test loads the calculator into
  pundit_calc with no host; the keypad plant presses 12 + 34 = and 7 / 0 and the display
  capture sees 46 and then the error pattern.
- `make pnr-boot` (ADDR_W 18) was started on the RTL before the frame-start flush and had
  not finished routing when this revision was written; there is no gate-level target yet.


## Layout

| folder | contents |
|---|---|
| `rtl/` | pundit_calc's RTL, one module per file; `rtl/files.f` is its file list |
| `rtl/common/` | cells the companion blocks share (Wishbone front end, glitch filter) |
| `rtl/norm/`, `rtl/vfd/`, `rtl/kam/`, `rtl/drum/`, `rtl/boot/` | each companion block's RTL, file list and lint/elab make fragment |
| `ucode/` | the shipped micro-programs: sources, the assembler and the assembled images it generates; the boot image builder |
| `doc/` | the specification |
| `tests/alu/`, `tests/scan/`, `tests/top/`, `tests/random/` | pundit_calc's unit and top-level tests (C++ with Verilator) |
| `tests/model/` | pundit_calc's C++ reference models: arithmetic, sequencer, scan timing, calculator; keypad plant, display capture |
| `tests/checkers/` | pundit_calc's bound SVA checker modules and their bind files (test builds only) |
| `tests/norm/`, `tests/vfd/`, `tests/kam/`, `tests/drum/`, `tests/boot/` | each companion block's models, tests, bound checkers, and for the released ones their proofs (`formal/`), mutant table and coverage exclusions |
| `tests/common/` | what the companion benches share: test runner, Wishbone bus model, the front end's checker |
| `tests/cases/` | vector files, key sequences and the calculator's flash image that the project writes, with their generators |
| `tests/formal/`, `tests/coverage/`, `tests/mutants/` | pundit_calc's proofs and mutant table; the coverage report and the mutant runner every block uses |
| `flow/` | ASAP7 flow settings and constraints: `make pnr` (pundit_calc), `make pnr-<block>`, `make gls`, `make gls-<block>`, `make alu-depth` |
| `lint/` | Verilator lint waivers, each with its reason |

## Test command

    make -k -j 8 --output-sync=line ci

`ci` runs `mutants formal coverage test lint elab` as jobs of that one make, so its `-j 8`
bounds the whole load: Verilator builds take their compile jobs from that make, and each
proof task and each mutant is one job. Test and mutant builds go through ccache (cache in
`build/ccache`, about 600 MB after one run).

- `lint`: Verilator `-Wall` and slang on pundit_calc and its checkers at DIGITS 3, 12
  and 16 and on each companion block and its checkers at three parameter sets, and
  Verible's format check.
- `test`: `test-alu`, `test-seq-model`, `test-scan`, `test-top` (pundit_calc) and
  `test-norm`, `test-vfd`, `test-kam`, `test-drum`, `test-boot`, all with assertions on
  and from random initial state on named seeds.
- `elab`: Yosys (`read_slang`) elaborates every block at the same parameter sets and
  finds no latch, combinational loop, undriven or multiply driven net.
- `coverage`, `formal`, `mutants`: pundit_calc, pundit_norm, pundit_vfd, pundit_kam and
  pundit_drum (`coverage-<block>`, `formal-<block>`, `mutants-<block>`, `calc`
  included); each fails on any miss, unparsed report, undecided proof, missing file or
  surviving mutant. pundit_boot is not in them yet.

`.ci/run` runs the command above and ends with its wall time and an `N passed, N failed`
line. Measured by `.ci/run` on a clean clone with an empty HOME on this 8-core machine,
with nothing else running: 1,079 passed, 0 failed in 1,070 s with the current checks (within
the half-hour aim); earlier runs on the same terms took 535 to 913 s, and one with a layout
routing beside it 740 s. Tools used:
Verilator 5.052 (with `verilator_coverage`), Yosys with
`read_slang`, SymbiYosys with abc pdr and smtbmc (bitwuzla), eqy, slang, Verible, g++,
ccache, GNU make and Python 3 (its standard library only). Outside the per-landing checks:
`make pnr` and `make pnr-<block>` (OpenROAD flow scripts in `$FLOW_HOME`; each then reads
the finished run's worst setup and hold slack over both corners, router DRC count, unrouted
nets and cell counts with `flow/pnr_verdict.py`, and passes only if it read them all, no
slack is negative and no DRC violation or unrouted net remains), `make gls` and
`make gls-<block>` (Icarus on a run's synthesized netlist), and `make alu-depth`.

## Known issues

pundit_calc:

- Program-store reads take two wait states, not one: `wb_dat_o` comes from a flop and the
  one-port RAM returns data the clock after its address.
- Coverage counts Verilator's line and branch points only (statements in procedural
  blocks and the arms of if, case and ?:); continuous assignments without a ?: and toggle
  or expression coverage are not measured (the same for every block).
- The formal proofs are per unit or small group of units. The program store's end-to-end
  statement is joined by hand from the port-level proofs and the RAM model's proof; that
  the RAM's write enable implies its enable is read from the RTL, not proved; the ASAP7
  RAM macro has no proof or model of its own. The execute-stage proof takes results from
  the unit's own write ports (their values are the simulation tests') and runs at DIGITS
  3, 4 and 12. The tick is a free input in the proofs of the units it feeds.
- The calculator is tested at DIGITS 3, 12 and 16 at SCAN_DIV 40, and at the default
  SCAN_DIV 3686 only at DIGITS 12 with two short directed sequences (21 keys).
- The divide meets its budget with no cycle to spare at every DIGITS (200 of 200 at 16).
- The port hold check from `wb_we_i` to the program-store macro's write enable is met by
  2.2 ps in `make pnr` (the flow's hold repair with its default margin); a run with a
  hold margin set in the flow settings was not tried.
- The keypad plant is ideal: ghost keys of the switch matrix and synchronizer
  metastability are not modelled.

CI:

- The CI command's wall time varies: 535 to 1,070 s on a quiet machine over the runs
  recorded (the spread not investigated), 740 s with one layout routing, and 2,149 s
  once with two layouts running (load average 15 to 24), over the half-hour aim. The
  mutants and the slowest proofs (kam's `commit_whole_w8`) set it.
- A proof's run time differs between runs of one model and grows with the load beside it:
  sby runs abc pdr with its anytime schedule (`pdr -l`). A task that passes its time limit
  fails `make formal` though no counterexample exists; drum's `done_once` did so once
  (more than 300 s; it now proves two invariants with its property and takes 6 to 8 s in
  twelve runs side by side). Six runs each, three at a time: kam's `commit_whole_w8`,
  which now proves lemmas too, 144 to 152 s of its 600 s limit; at load average 4 to 9,
  calc's `exec.fwd_rd_d12` and `exec.fwd_rs_d12` up to 80 and 74 s and vfd's
  `drive.anodes_stable_while_lit_g16` up to 78 s of 300 s, and every other slow task
  measured under a fifth of its limit. Not every task was measured this way.

Companion blocks:

- pundit_norm: the proof that a tracked operand's invalid flag travels with it runs at
  IN_DIGITS 4 / OUT_DIGITS 3 only (undecided at 32/16 after 13 minutes; its twin runs at
  every parameter set); the plan, renormalisation, format and range units have no proof
  of their own (the vectors, the model and the checkers cover them); FIX clamps decimals
  to OUT_DIGITS - 1, so a request for more decimals falls back to SCI.
- pundit_vfd: the lit window and the filament dead time are proved only at the smallest
  timing (P 2, S 65, B 1, on-time 0, 1 and 64 ticks; H up to 7) and the on-time clamp is
  not proved; the tests, twins and model check them at every timing they use. One
  unreachable branch of `pvfd_scan.sv` is counted as a miss, as exclusions name whole
  lines.
- pundit_kam: memory-window reads take two wait states, not the family's one (the read
  port is registered). An uncorrectable host read answers ERR and also sets a cause and a
  counter, the block's one stated exception to "ERR has no side effect". A write that
  lands only in the wrong entry leaves the intended entry's old word valid (the index fold
  catches the wrong entry, not the stale one). A `por_i` released before `rst_i` gives a
  warm start (check, then MEMORY_LOST) instead of a cold one. The register unit takes the
  bus strobe and gives its read hold as two flat signals beside its interfaces. The bench
  has its own Wishbone master, as the shared one answers with one wait state only.
  `p_commit_whole` is proved at WORDS 8 only (not finished at 64). Verilator does not
  count the `if` branch of `count_next` in `pkam_regs.sv`, which is reached (98.9%).
- pundit_drum: a timing mark missing just before the reset pulse gives two SYNC faults
  (LONG, then LONG again right after resynchronization), and an extra pulse just before it
  EXTRA then SHORT, so the cut line is struck one revolution later. An extra pulse in the
  second part of an interval is caught only at the next real pulse, and a hammer whose
  DELAY ended before that may have struck part of a wrong character (the chapter's stated
  limit); the line is then cut off and struck again, never reported done. The
  fault-placement cover points use bench-side copies of the scheduler and gap counter
  built from the chapter.
- pundit_drum: the guarantee that no line struck from a wrongly numbered or extra pulse
  reports LINE_DONE is for one fault in an interval. Two can cancel: an extra pulse in a
  missing mark's place, or, with MAX_INTERVAL near 2 x MIN_INTERVAL, a missing mark next
  to one early by more than the drum's tolerance (found by the random test at MAX_INTERVAL
  = 2 x MIN_INTERVAL - 1, where its runs now place only faults that keep the numbering);
  the worked example's pair finds the second. A reset sensor moved for good (one position
  early on every revolution) is found once (COUNT) and then numbers every revolution
  alike, wrongly. A cut attempt's strikes stay on the paper under the re-strike, and one
  from an extra or late pulse that passed its own check may be off its character (by up
  to MAX_INTERVAL - MIN_INTERVAL clocks of travel); LINE_DONE then vouches for the
  re-strike only, so a host that must not deliver such a line treats a SYNC between QUEUE
  and LINE_DONE as a spoilt line (the block has no per-line flag for it).
- pundit_drum, changes from 1.0 that cost time or need the host: a line now ends no earlier
  than MIN_INTERVAL after its last timing pulse, so the feed fits before the next reset
  pulse less often (in the throughput test the longest feed that keeps one line per
  revolution went from 193 to 183 clocks); a line cut off by a fault is struck again one
  revolution later than in 1.0, and the first line after the motor starts waits for a
  revolution begun at speed; START is refused until the host writes MIN_INTERVAL and
  MAX_INTERVAL with MAX_INTERVAL < 2 x MIN_INTERVAL (the reset values are refused).
- pundit_boot: not released: no coverage, proofs, mutants, layout figures or gate-level
  target yet. In quad mode CS_HIGH must cover the part's output-disable time plus the
  board round trip (the chapter says how to choose it; the block does not check it).
  PROGRESS.RECORDS after a failed last write of a record is not defined by the chapter and
  not checked. The master's ACK input reaches the word path's enables through several
  levels of logic, by design, unmeasured until `make pnr-boot` finishes. Three
  refusals are made by no test in a way that would show a side effect on CMD: a page
  crossing is refused only after a program of the same OP, the SEL rule is exercised on
  FLASH_ADDR only, and no test shows a write in the strap window refused. One-line faults that
  load CMD on such a refused write, or drop the strap window from the write lock, pass
  `make test-boot` (each run on a copy of the RTL).
