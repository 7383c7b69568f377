Physical implementation
=======================

The block is laid out with the stock OpenROAD flow scripts on ASAP7: ``make pnr`` runs
them on ``flow/asap7/config.mk`` and ``flow/asap7/constraint.sdc`` in ``build/pnr``. It is
not one of the per-landing checks.

The flow ends with status 0 whatever its slack and DRC figures, so ``make pnr`` then reads
the finished run with ``flow/pnr_verdict.py`` (as every ``make pnr-<block>`` does) and
prints, on one line:

* the worst setup and the worst hold slack after extraction, from the finish stage's
  metrics; each is the worst over both corners, printed with the corner of its worst path
  in the finish report, which must agree with it;
* the detailed router's DRC count after its last iteration, from its stage metrics;
* the unrouted nets, counted by ``openroad`` in the final database: signal nets with two
  or more terminals and no wire (the flow itself gives no count);
* the cell counts after synthesis (the synthesis report) and in the layout (the finish
  stage's metrics: taps and buffers included, fill cells not).

It prints PASS only if every figure was read, no slack is negative and the DRC and unrouted
counts are 0. A missing report, metric or section, or a figure that does not parse, is a
FAIL; a flow that stops early is a FAIL with the path of its logs.

Clock and corners
-----------------

One clock, ``clk_i``, at 400 MHz: a 2500 ps period (ASAP7's constraints are in ps). Setup
is checked at the slow corner and hold at the fast corner, both in every timing report.

====== ===================== ========= =========== ===================================
corner library               voltage   temperature used for
====== ===================== ========= =========== ===================================
WC     SS, NLDM, RVT         0.63 V    100 C       synthesis, setup
BC     FF, NLDM, RVT         0.77 V    25 C        hold
====== ===================== ========= =========== ===================================

The layout is made at DIGITS = 16 (``PCALC_DIGITS`` in the flow settings), the widest legal
width, which has the longest carry and next-PC paths; SCAN_DIV only sets a counter's
terminal value and keeps its default.

Port delays
-----------

Every port but the clock, reset and the keypad columns included, has a latest arrival
(``-max``) of 500 ps, a fifth of the period, for setup at the slow corner, and an earliest
arrival (``-min``) for hold at the fast corner:

.. list-table::
   :header-rows: 1
   :widths: 22 11 11 56

   * - ports
     - ``-max``
     - ``-min``
     - why
   * - ``wb_*`` inputs, ``rst_i``
     - 500 ps in
     - 0 ps in
     - the Wishbone master and the reset source are flops in the same clock domain; 500 ps
       covers their clock to output and the wiring to the block. Such a flop may change its
       output right after the edge, and STA may count on no clock to output, so 0 ps
   * - ``kp_col_i``
     - 500 ps in
     - 0 ps in
     - asynchronous, but its only load is the first synchronizer flop, so it is timed like
       the other inputs, not excepted
   * - all outputs
     - 500 ps out
     - -30 ps out
     - every output is a flop; 500 ps covers the wiring and the receiving flop's setup. The
       output must hold 30 ps past the edge for the receiving flop's hold: the platform's
       DFFHQNx1 at the fast corner needs up to about 30 ps, so -30 ps

Inside the block the Wishbone inputs keep the remaining 2000 ps: the slave's command
strobes, program-store request and register-file write enables are combinational in the
accepting clock and end at the sequencer's next-PC select, the RAM address and the
register file's write enables. With 0 ps at the inputs, the flow's hold repair pads every
input path with too little logic to cover its end point's hold: ``wb_dat_i``, for one,
reaches the program-store macro's ``wd_in`` pin (hold 50 ps) through no logic. There are no
timing exceptions.

Program store macro
-------------------

``pcalc_ram_256x32`` is the program store's only RAM. With ``PCALC_ASAP7_MACROS`` defined
(the flow settings define it) it is the platform's ``fakeram7_256x32``, one port, no write
mask, which is why the host refuses partial-select program-store writes:

=========== ================ ======================================================
wrapper     macro            figures from the macro's Liberty view
=========== ================ ======================================================
clk_i       clk              minimum period 157 ps
en_i        ce_in            setup 50 ps, hold 50 ps
we_i        we_in            setup 50 ps, hold 50 ps
addr_i      addr_in          setup 50 ps, hold 50 ps
wdata_i     wd_in            setup 50 ps, hold 50 ps
rdata_o     rd_out           clock to output 218 ps
=========== ================ ======================================================

The macro is 8.36 um by 42 um; the floorplan is a fixed 80 um square die with a core from
4 um to 76 um, a 2 um halo around the macro and a placement density of 0.5. The macro has
one Liberty view, used at both corners.

Without the define the wrapper is a behavioural array with the macro's behaviour: a write
returns the word's old contents (read before write), and the output is undefined, driven
X, in the clock after an edge at which the RAM is not enabled. Nothing reads the output
then: the sequencer fetches at every edge while it runs and the slave captures host reads
in the clock after the request. The platform's own simulation model of the macro merges
write data into the old word with an OR, so it is not used for gate-level simulation; a
model with plain writes must stand in for the macro there.

Synthesis settings
------------------

The SystemVerilog front end is slang (packages and interfaces as written). ``-noabc`` keeps
ABC out of Yosys's coarse synthesis and the platform's adder map is emptied, so the digit
carry lookahead keeps the RTL's own structure; the final mapping to ASAP7 cells is the
flow's own. The register file and all other logic are standard cells.

What has been run
-----------------

* Yosys with ``read_slang``, the macro define and the macro's Liberty view read as a black
  box: the whole design elaborates at DIGITS = 16 with one ``fakeram7_256x32`` instance and
  passes ``check -assert``.
* ``make pnr`` at DIGITS = 16, to the end, three times. The first run used the RTL before
  two later edits (the Wishbone slave no longer repeats START's cause clear; the
  sequencer's constants take their widths from the package); the second used the RTL
  before the cycle-abort change of the Wishbone slave and the display width constant; the
  third, on a clean copy of the repository, used the released RTL as it stands.
  Figures from the flow's reports, with placement, global-route and, at the finish,
  extracted parasitics:

  =================== ==================== =================== ===============
  run, stage          worst setup slack WC worst hold slack BC violations
  =================== ==================== =================== ===============
  1st, floorplan      +1142 ps             +36 ps              0
  1st, clock tree     +637 ps              +45 ps              0 setup, 0 hold
  1st, global route   +565 ps              +40 ps              0 setup, 0 hold
  1st, finish         +625 ps              +32 ps              0 setup, 0 hold
  2nd, finish         +547 ps              +47 ps              0 setup, 0 hold
  3rd, finish         +540 ps              +46 ps              0 setup, 0 hold
  =================== ==================== =================== ===============

  Third run (the release), routed: 11,851 cells after synthesis, every net routed, 0
  router DRC violations after the last iteration, no antenna violations, design area
  1,737 um^2 at 34% utilisation of the 72 x 72 um core; the minimum period is 1960 ps
  (510 MHz) against the 2500 ps target, and the worst hold path is the keypad column
  synchronizer at the fast corner (+46.4 ps). Second run: 11,971 cells, 1,729 um^2 at
  33%, minimum period 1953 ps (512 MHz).
  Its worst setup path starts at the execute stage's operation register and ends at a
  return-stack entry: the ALU's flags decide the D instruction's condition, hence a taken
  CALL and the issue strobe that enables the stack. In the first run the worst path
  ended at the program store's address pin, through N of a SUBX, the forwarding select
  of rs, the DC_RS0 zero test and the next-PC select. The worst hold path is in the
  keypad column synchronizer at the fast corner (second run) and the PC register to the
  macro (first run).
* ``make pnr`` a fourth time, on the RTL with START's key drop in the key register and
  under the port ``-min`` delays, on a clean copy of the repository; its verdict: ``pnr:
  setup WC +454.8 ps, hold BC +2.2 ps, DRC 0, unrouted nets 0 of 11801, cells 11766
  synthesized, 12567 laid out``, ``PASS pnr``. The slacks are the worst over both corners.
  From its reports: minimum period 2045.2 ps (489 MHz); the worst setup path (WC) starts
  at the execute stage's operation register (``u_exec.x_op_q[4]``) and ends at the
  program-store macro, through the flags, the D instruction's condition and the next-PC
  select to the RAM address; the worst hold path (BC) is the one the ``-min`` delays
  expose, ``wb_we_i`` (0 ps earliest arrival) to the macro's ``we_in`` pin (hold 50 ps),
  met by +2.2 ps after the flow's hold repair (548 hold buffers inserted at the clock tree
  stage). 857 flops; 1,418 um^2 of standard cells at 34% of the core; 0 router DRC
  violations after the last of 5 iterations, no antenna violation, no slew, capacitance
  or fanout violation. The earlier runs' hold figures came from port delays whose earliest
  arrival was also 500 ps, which no port path could fail.
* Not yet run: a layout at DIGITS = 3 or 12.

Gate-level simulation
---------------------

``make gls`` runs the flow's synthesized netlist in Icarus Verilog on the platform's
standard-cell models (``*RVT*.v`` and ``empty.v`` from the platform's ``verilog/stdcell``
folder, read where the flow installs them) and on ``flow/gls/fakeram7_256x32.sv``, a model
of the program-store macro of our own. Like ``make pnr`` it is not a per-landing check. It
takes ``results/asap7/pundit_calc/base/1_synth.v`` from ``PNR_DIR`` (default
``build/pnr``), or ``1_2_yosys.v`` where the flow writes the synthesized netlist under that
name; ``GLS_NETLIST`` names any other netlist, the routed ``6_final.v`` for one. The bench
is built for DIGITS = 16, the flow's width (``GLS_DIGITS`` must match ``PCALC_DIGITS``). A
missing netlist, cell library or simulator is a FAIL, as is a run that stops before its
summary line.

The macro model has the macro's ports and read timing: a write replaces the word and
returns its old contents, and the output is X after an edge at which ``ce_in`` is low. A
write that is enabled by an unknown ``ce_in`` or ``we_in``, or that goes to an unknown
address, sets every word it could have written to X and prints a line, so an X in the
netlist's RAM controls shows up as spoilt program words rather than passing unseen.

Icarus starts every flop and every RAM word at X. Expected values come from the
specification and from integer arithmetic in the bench, never from the design:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - check
     - what must hold
   * - ``reset_known``
     - ``rst_i`` high for 4 clocks with CYC and STB low, the keypad columns released and
       every other bus input X; then ``wb_ack_o``, ``wb_err_o``, ``irq_o``,
       ``key_valid_o``, ``kp_row_o``, ``disp_com_o``, ``disp_seg_o`` and ``key_code_o`` are
       known at the end of reset and at every clock of 64 idle clocks after it
   * - ``pstore_load``
     - the multiply program's image, ``ucode/mul.hex``, written over Wishbone and
       read back word for word (the two-wait-state read)
   * - ``mul_nines``, ``mul_digits``, ``mul_short``
     - the multiply program from entry 0 (START with IRQ_EN) on 9999999999999999 x
       9999999999999999, 3141592653589793 x 2718281828459045 and 1234567890123456 x 5:
       R1 and R2 hold the low and high halves of the product, R0 and the untouched R3..R7
       keep their values, the CSR reads PC 2, DONE as the only cause, IRQ_EN, C = 0,
       N = 0, Z set exactly when the high half is zero, RUNNING, KEY_AVAIL and
       KEY_OVERRUN clear and a known key code (its reset value is not the
       specification's); the clocks with RUNNING high, timed by ``irq_o``, are at most
       10*DIGITS+8
   * - ``err_running``
     - while ``mul_nines`` runs, a program-store write, a program-store read and a
       register-file write each end with ERR and read data 0, and RUNNING is still set
       after them; afterwards every program word and R7 are unchanged
   * - ``err_unmapped``
     - reads and writes at 0x440 (reserved) and 0xC00 end with ERR and read data 0
   * - ``control_known``
     - every control output above is known at every clock from the end of reset to the
       end of the run, and ACK and ERR are never high together

The simulation has no delays: it checks the netlist's logic and its reset, not its
timing, which is the timing reports' job. It does not exercise the keypad or the display
beyond their reset values, and runs one micro-program at one width.

What has been run:

* ``make gls`` on the synthesized netlist (11,766 cells) of the fourth ``make pnr`` run,
  the current RTL: every check passes; the multiplies took 165, 95 and 26 clocks with
  RUNNING high against the limit of 168.
* ``make gls`` on the synthesized netlist (11,851 cells) of the third ``make pnr`` run,
  the released RTL: every check passes. The multiplies (the standalone image, CALL and
  HALT included) took 165, 95 and 26 clocks with RUNNING high against the limit of 168.
* The same on the second run's netlist (11,971 cells), with the multiply image before it
  became a subroutine: every check passes; 163, 93 and 24 clocks. Compiling and
  simulating take about 4 s together.
* The same on the synthesized netlist of the first layout run described above (11,658
  cells) and on that run's routed ``6_final.v``: every check passes, with the same cycle
  counts.
* To see that the bench can fail, three faults were made once in copies in the build
  folder, on the current run's netlist, and each run against it: the ``irq_o`` flop's
  D input tied to its own output, so reset never reaches it (``reset_known``, the
  multiplies and ``control_known`` fail), one XNOR2 cell changed to XOR2 (the
  multiplies and ``err_running`` fail), and the macro model
  changed to OR the write data into the old word as the platform's model does
  (``pstore_load``, the multiplies, ``err_running`` and ``control_known`` fail). With
  one clock of reset instead of four every check still passes.
