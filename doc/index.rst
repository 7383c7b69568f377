pundit-calc specification, version 1.1
======================================

pundit-calc is the logic die of a desk or handheld calculator: a BCD adder/subtractor with
digit-level carry lookahead, a micro-programmed sequencer whose programs do multiply and
divide, an eight-word register file, a 4x4 keypad scanner, a four-digit seven-segment
display scanner and a 32-bit Wishbone B4 classic host port. One clock (400 MHz on ASAP7),
one synchronous active-high reset. Version 1.1 is the release of that block, pundit_calc,
with its shipped micro-programs: version 1.0 with START's drop of an unread key made in the
key register at START's accepting edge, so no key pressed just after START is lost. The
chapters after *Verification* describe the companion blocks of the same family, each usable
alone: the normalizer pundit_norm and the display driver pundit_vfd, released as version
1.0, and the print-drum sequencer pundit_drum, released as version 1.1; the keep-alive
memory pundit_kam, with every release check, the layout included, run on its current RTL;
and the SPI flash boot loader pundit_boot, not yet released, which fills and starts the
family's blocks from a serial NOR flash so the die runs with no host.

The reference documents are the *VHDL circuit listings: adder, multiplier, divider,
keyboard scan and display circuits* (sections 5-1 adder/subtractor, 5-2 multiplier, 5-3
divider, 5-4 keyboard scan, and the display circuit part that follows 5-4), cited below
as "the listings".

.. toctree::
   :maxdepth: 2

   units
   host
   isa
   ucode
   calculator
   pipeline
   alu
   scan
   core
   physical
   verification
   family
   norm
   vfd
   kam
   drum
   boot

Block diagram
-------------

::

   Wishbone ──► pcalc_wb_slave ──ctrl_if──► pcalc_useq ◄──fetch_if──► pcalc_pstore ─► pcalc_ram_256x32
                 │ CSR, ERR rules            │ F/D, next-PC, stack,
                 │                           │ LC, DC, faults, run control
                 ├──rf_host_if──┐            │ issue_if      ▲ flags, operand checks
                 │              ▼            ▼               │
                 │        pcalc_regfile ◄──rf_if── pcalc_exec (X) ── pcalc_alu
                 ├──pstore_host_if──►pcalc_pstore     │ key_if        │ disp_if
                 └──key_if (status)                   ▼               ▼
   kp_col_i ─► pcalc_sync2 ─► pcalc_keypad ◄─tick_if─ pcalc_scan_tick ─tick_if─► pcalc_display
   kp_row_o ◄─────────────────┘                                                   disp_seg_o, disp_com_o

Parameters
----------

======== =================== =============== ===========================================
name     default legal range meaning
======== =================== =============== ===========================================
DIGITS   12                  3 .. 16         BCD digits per register and per ALU operand
SCAN_DIV 3686                16 .. 1,048,575 clocks per scan tick (20-bit counter)
======== =================== =============== ===========================================

Elaboration fails (``$fatal``) outside either range. SCAN_DIV's lower bound keeps the
keypad column synchronizer (two clocks) and the board's settling well inside one tick;
the upper bound is the 20-bit counter. At 400 MHz, 400,000 gives a 1 kHz tick.

Top-level ports
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 8 72

   * - port
     - dir
     - meaning
   * - clk_i
     - in
     - the clock
   * - rst_i
     - in
     - synchronous reset, active high
   * - wb_adr_i[11:2]
     - in
     - word address within the 4 KiB window
   * - wb_sel_i[3:0]
     - in
     - byte lane selects
   * - wb_cyc_i
     - in
     - bus cycle
   * - wb_stb_i
     - in
     - strobe
   * - wb_we_i
     - in
     - write
   * - wb_dat_i[31:0]
     - in
     - write data
   * - wb_dat_o[31:0]
     - out
     - read data, valid with wb_ack_o
   * - wb_ack_o
     - out
     - transfer acknowledged
   * - wb_err_o
     - out
     - transfer refused, no side effect
   * - kp_row_o[3:0]
     - out
     - keypad rows, one-cold, active low
   * - kp_col_i[3:0]
     - in
     - keypad columns, active low (board pull-ups), asynchronous
   * - disp_seg_o[6:0]
     - out
     - segments {g,f,e,d,c,b,a}, active high
   * - disp_com_o[3:0]
     - out
     - digit commons, one-cold, active low, digit 0 (rightmost) on bit 0
   * - key_valid_o
     - out
     - one-clock strobe per accepted key
   * - key_code_o[3:0]
     - out
     - code of the last accepted key
   * - irq_o
     - out
     - level: the sequencer is halted and IRQ_EN is set

Every output is driven from a flop.

Reset state
-----------

Reset (rst_i high at a clock edge) puts every unit into this state; the program store and
the register file keep their contents (register data is not reset, and an instruction in X
at the reset edge still writes its registers).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - state
     - after reset
   * - sequencer
     - halted, PC 0, no cause set, return stack empty
   * - flags C, Z, N, sign nibble, X digit
     - 0
   * - loop counter LC, digit counter DC
     - 0
   * - IRQ_EN, irq_o
     - 0
   * - Wishbone
     - no ACK or ERR pending
   * - scan tick counter
     - 0 (first tick SCAN_DIV clocks after reset)
   * - keypad
     - scan count 0 (row 0 driven: kp_row_o = 1110), debounce 63, no key available,
       overrun 0, key_valid_o 0, key_code_o 0, key register code 0
   * - display
     - digit 0 (disp_com_o = 1110), segments off, display register all blank (1111)
