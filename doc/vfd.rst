pundit_vfd 1.0: vacuum-fluorescent display driver
=================================================

``pundit_vfd`` drives a multiplexed vacuum-fluorescent (VFD) calculator tube of GRIDS
digits: one grid at a time, with the anodes of that digit, a blanking interval before
every digit, brightness by on-time, and an AC filament drive. The host writes characters
into a double-buffered display memory and swaps it at a frame boundary. It is a companion
block of pundit_calc and follows the family's conventions (see *Companion blocks: shared
conventions and cells*). Its files are under ``rtl/vfd/``, listed in ``rtl/vfd/files.f``;
the package ``pvfd_pkg`` holds every constant named here. This chapter is version 1.0 of
the block, its release: the verification and physical sections give what was run on it.
Key scanning on the grid strobes is a later version and not part of this one.

The tube and its drivers
------------------------

A VFD tube holds a directly heated cathode (the filament), one grid per digit and, under
the grids, phosphor-coated anodes: segments a to g, a decimal point and a comma per digit.
The anodes of the same segment in every digit are wired together, so the tube is
multiplexed: a segment glows only while its anode and the grid over it are both driven
positive with respect to the filament. The driver lights one grid at a time with that
digit's anodes.

::

              +Vpp (tens of volts)
                │
   grid_o[k] ──►[HV source driver]──► grid k          one per grid
   anode_o[i]──►[HV source driver]──► anode i         9, shared by every digit
   fil_a_o ───►[H-bridge leg A]──┐
                                 filament (a few volts AC)
   fil_b_o ───►[H-bridge leg B]──┘

Every output is a logic-level, active-high flop; 1 means "drive this electrode positive"
(for the filament: the bridge conducts from that end). The high-voltage drivers and the
bridge are on the board.

* Ghosting: the drivers and the tube's electrodes are slow and capacitive, so changing the
  anodes while a grid is on, or switching grids while anodes are on, shows a faint copy of
  one digit in its neighbour. Each slot therefore starts with a blanking interval with
  every grid and anode off, and the anode pattern changes only inside it.
* Filament: DC on the filament makes one end of the tube brighter than the other, so it is
  driven with a square wave through the bridge. The two legs must never conduct together
  (a short across the supply): a dead time with both off separates every change.

Block diagram
-------------

::

   Wishbone ─► pcom_wb_front ─reg_if─► pvfd_regs ─────fil_if─────► pvfd_fil ─► fil_a_o, fil_b_o
                                        │      │   └─► irq_o
                                bank_if │      │ cfg_if (active copies, frame events)
                                        ▼      ▼
                                   pvfd_dmem   pvfd_scan ─► grid_o
                                   2 x GRIDS   │ prescaler, slot timer, frame boundary
                                        │      │ scan_if (grid_idx, pattern_load, lit_next)
                               front_if │      ▼
                                        └────► pvfd_decode ──pattern──► pvfd_anode ─► anode_o
                                               characters, LZB          pattern register

Parameters
----------

====== ======= =========== ==========================================
name   default legal range meaning
====== ======= =========== ==========================================
GRIDS  12      2 .. 16     grids (digits) of the tube
====== ======= =========== ==========================================

Elaboration fails (``$fatal``) outside the range.

Top-level ports
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - port
     - dir
     - meaning
   * - clk_i
     - in
     - the clock
   * - rst_i
     - in
     - synchronous reset, active high
   * - wb_adr_i[11:2], wb_sel_i[3:0], wb_cyc_i, wb_stb_i, wb_we_i, wb_dat_i[31:0]
     - in
     - Wishbone B4 classic slave inputs
   * - wb_dat_o[31:0], wb_ack_o, wb_err_o
     - out
     - Wishbone responses, one wait state
   * - grid_o[GRIDS-1:0]
     - out
     - grid k on bit k, active high; grid 0 is the rightmost (least significant) digit; at
       most one bit set
   * - anode_o[8:0]
     - out
     - active high: bits 6..0 segments g..a (a on bit 0, as pundit_calc's
       ``disp_seg_o``), bit 7 decimal point, bit 8 comma; nonzero only while a grid is on
   * - fil_a_o, fil_b_o
     - out
     - filament bridge legs, active high, never both high
   * - irq_o
     - out
     - level: a cause is set and enabled

Every output is driven from a flop.

Units and interfaces
--------------------

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - unit
     - file
     - role and ports besides ``clk_i``, ``rst_i``
   * - pundit_vfd
     - rtl/vfd/pundit_vfd.sv
     - top: parameter GRIDS, flat ports, the range check, instances and interfaces
   * - pcom_wb_front
     - rtl/common/pcom_wb_front.sv
     - the family's Wishbone front end: the ``wb_*`` ports, ``pcom_reg_if.front``
   * - pvfd_regs
     - rtl/vfd/pvfd_regs.sv
     - parameter GRIDS; address decode, refusal rules, registers, active copies, swap
       pending, causes, ``irq_o``; ``pcom_reg_if.regs``, ``pvfd_cfg_if.regs``,
       ``pvfd_bank_if.regs``, ``pvfd_fil_if.regs``
   * - pvfd_dmem
     - rtl/vfd/pvfd_dmem.sv
     - parameter GRIDS; the display-memory wrapper: two banks of GRIDS entries in flops
       (at most 320 bits), the front-bank select; ``pvfd_bank_if.dmem``,
       ``pvfd_front_if.dmem``
   * - pvfd_scan
     - rtl/vfd/pvfd_scan.sv
     - parameter GRIDS; prescaler, slot timer, grid counter, frame boundary, the
       ``grid_o`` flops; ``pvfd_cfg_if.scan``, ``pvfd_scan_if.scan``, ``grid_o``
   * - pvfd_decode
     - rtl/vfd/pvfd_decode.sv
     - parameter GRIDS; combinational (no clock, no reset): character table, raw mode,
       leading-zero blanking; ``pvfd_cfg_if.decode``, ``pvfd_front_if.decode``,
       ``pvfd_scan_if.decode``
   * - pvfd_anode
     - rtl/vfd/pvfd_anode.sv
     - the anode pattern register and the ``anode_o`` flops; ``pvfd_scan_if.anode``,
       ``anode_o``
   * - pvfd_fil
     - rtl/vfd/pvfd_fil.sv
     - filament driver, its active timing copy, the ``fil_a_o``, ``fil_b_o`` flops;
       ``pvfd_fil_if.fil``

Every interface also has a ``monitor`` modport (all inputs) for the bound checkers.
``pcom_reg_if`` is described in the family chapter.

.. list-table:: pvfd_cfg_if (modports regs, scan, decode, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - scan_en
     - regs
     - CTRL.SCAN_EN; acts at once
   * - prescale[15:0]
     - regs
     - active PRESCALE
   * - slot_len[11:0], blank_len[11:0]
     - regs
     - active SLOT_LEN and BLANK_LEN
   * - on_len[11:0]
     - regs
     - active on-time in ticks, min(BRIGHT, SLOT_LEN - BLANK_LEN) of the active copies
   * - lzb_en
     - regs
     - active CTRL.LZB_EN (to the decoder)
   * - boundary
     - scan
     - the edge that ends this clock is a frame boundary
   * - frame_start
     - scan
     - that boundary starts a frame
   * - scanning
     - scan
     - STATUS.SCANNING
   * - grid_idx[3:0]
     - scan
     - the slot's grid, STATUS.GRID

.. list-table:: pvfd_bank_if (modports regs, dmem, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - we
     - regs
     - write ``wentry`` into back-bank entry ``idx`` at the edge that ends this clock
   * - idx[3:0]
     - regs
     - entry index of the write and of both reads
   * - wentry
     - regs
     - ``entry_t``: the entry to write
   * - swap
     - regs
     - exchange the banks at the edge that ends this clock (``boundary & pending``)
   * - back_rentry, front_rentry
     - dmem
     - ``entry_t`` at ``idx`` of the back and the front bank, combinational
   * - front_sel
     - dmem
     - the bank in front (STATUS.FRONT)

.. list-table:: pvfd_front_if #(GRIDS) (modports dmem, decode, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - entries[GRIDS-1:0]
     - dmem
     - ``entry_t`` each: every front-bank entry, ``entries[k]`` for grid k; changes only
       at a swap

.. list-table:: pvfd_scan_if (modports scan, decode, anode, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - grid_idx[3:0]
     - scan
     - the slot's grid; changes at the slot's first edge
   * - pattern_load
     - scan
     - high in the first clock of each slot: the anode unit loads ``pattern`` at the edge
       that ends it
   * - lit_next
     - scan
     - the slot's grid and its anodes are on in the next clock
   * - pattern[8:0]
     - decode
     - anode pattern of entry ``grid_idx``, ordered as ``anode_o``

.. list-table:: pvfd_fil_if (modports regs, fil, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - en
     - regs
     - FIL_CTRL.FIL_EN; acts at once
   * - half[15:0], dead[15:0]
     - regs
     - FIL_TIME as last written; the driver takes them at each period start
   * - running
     - fil
     - STATUS.FIL_RUNNING

Scan timing
-----------

Three units of time, all exact to the clock:

* Tick: the prescaler counts 0 .. PRESCALE and wraps, so one tick lasts
  P = PRESCALE + 1 clocks (PRESCALE 1 .. 65,535, so P is 2 .. 65,536).
* Slot: SLOT_LEN = S ticks. The slot starts with BLANK_LEN = B ticks of blanking (every
  grid and every anode off), then its grid and anodes are on for ON ticks, then all are
  off for the remaining S - B - ON ticks.
* Frame: GRIDS slots, grid 0 first, then grid 1, up to grid GRIDS-1, then the next frame.

::

   ON          = min(BRIGHT, S - B)                      ticks
   on-time     = ON * P                                  clocks, equal for every grid
   slot        = S * P                                   clocks
   frame       = GRIDS * S * P                           clocks
   duty        = ON / S                                  of each slot, for its grid

Legal values: B >= 1 and S - B >= 64, so BRIGHT = 0 .. S - B gives at least 64 linear
steps of P clocks each (a SLOT write breaking either rule is refused). BRIGHT is any value
0 .. 4,095; above S - B it is clamped to S - B (full on-time, the grid on to the end of
its slot). BRIGHT = 0 keeps every grid off. After reset (GRIDS = 12): P = 100, S = 320,
B = 32, ON = 288, so a slot is 32,000 clocks (80 us), blanking 8 us, a frame 384,000
clocks (0.96 ms, 1,041.7 Hz), one brightness step 250 ns.

One slot, clocks counted from the slot's first edge (clock c lasts from edge c to edge
c+1):

::

   clock c        0    | 1  ..  B*P-1    | B*P .. (B+ON)*P-1   | (B+ON)*P .. S*P-1   | next slot's 0
   grid_o[k]      0    | 0               | 1                   | 0                   | 0
   anode_o        0    | 0               | pattern(k)          | 0                   | 0
   pattern_q      old  | pattern(k)      | pattern(k)          | pattern(k)          | pattern(k)
   pattern_load   1    | 0               | 0                   | 0                   | 1
                  |<-blanking, B ticks-->|<----on, ON ticks--->|<----off, S-B-ON---->|

Clock 0 of a slot is the first clock of its blanking; pattern_q loads at the edge that
ends it, so from clock 1 it holds the slot's own pattern.

One frame (F is the frame's first edge):

::

   edge        F              F+S*P          F+2*S*P   ..   F+(GRIDS-1)*S*P   F+GRIDS*S*P = next F
               | slot 0       | slot 1       |  ..          | slot GRIDS-1     | slot 0
   grid_o[0]   ___/‾‾‾‾‾‾‾‾\_____________________________________________________/‾‾‾
   grid_o[1]   ________________/‾‾‾‾‾‾‾‾\__________________________________________
   grid_o[G-1] ____________________________________________/‾‾‾‾‾‾‾‾\_______________
   boundary    in the last clock of slot GRIDS-1: swap, active copies and FRAME cause at next F

* Grid k is on in clocks B*P .. (B+ON)*P - 1 of slot k and nowhere else; at most one grid
  is on in any clock.
* ``anode_o`` is grid k's pattern in exactly the clocks in which grid k is on, and 0 in
  every other clock; grid and anodes switch on and off at the same edges, both from flops.
* The anode pattern register loads at the edge that ends clock 0 of the slot, inside the
  blanking (B*P >= 2 clocks because P >= 2), and holds for the rest of the slot.
* Apart from a disable, nothing the host does moves an edge within a frame: every
  register that shapes the timing is used through its active copy.

Frame boundary, active copies
-----------------------------

PRESCALE, SLOT (SLOT_LEN, BLANK_LEN), BRIGHT and CTRL.LZB_EN are each held twice: the
register copy, written by the host and returned by reads, and the active copy, which the
scanner and the decoder use. At every frame-boundary edge the active copies load the
register copies as they were in the clock before that edge, so a write accepted at a
boundary edge takes effect at the following boundary. The boundary edges are:

* the edge that ends the last clock of a frame (the next frame starts there);
* the edge after a clock in which the scanner is idle or CTRL.SCAN_EN is 0, that is every
  edge while the scanner is disabled, and the edge at which it stops.

So while scanning, a change shows from the next frame's first edge; while disabled, from
the next edge. The bank swap (below) happens at the same boundary edges.

Enable and disable
------------------

CTRL.SCAN_EN is not shadowed. A write that clears it, accepted at edge E, stops the
scanner at edge E+1: from then on every grid and anode is off (the write's ACK is high
in the clock after E, the outputs are off from the clock after that). A write that sets it
while the scanner is idle, accepted at edge E, makes E+1 the first edge of a frame: slot 0,
blanking first, the active copies and any pending swap taken at E+1. Setting it while
scanning, or clearing it while idle, changes nothing.

Display memory and bank swap
----------------------------

Two banks of GRIDS entries; one is in front (shown), the other is the back bank (written
by the host). After reset bank 0 is in front and both banks hold the blank entry
(``0x0000_000F``). Host writes go to the back bank; the host may read either bank.

* COMMAND.SWAP sets SWAP_PENDING at its accepting edge.
* At the next frame-boundary edge (pending as it was before that edge) the banks exchange
  roles, SWAP_PENDING clears and the SWAP cause sets, all at that edge. A SWAP accepted at
  a boundary edge waits for the following boundary. While the scanner is disabled every
  edge is a boundary, so the swap follows one edge after the command.
* While SWAP_PENDING is set, back-bank writes and a second SWAP are refused (ERR): the
  bank about to be shown cannot change, and one command is one swap.
* After a swap the back bank holds what was shown before it; the host writes every entry
  it wants changed before the next SWAP.

The front bank changes only at a boundary edge, and the decoder reads only the front
bank, so every frame shows one bank and one LZB_EN setting from its first slot to its
last.

Entry format
------------

One 32-bit word per entry; bits marked 0 read 0 and are dropped on write.

======= ======== ============================= ===================================
bits    field    decoded mode (RAW = 0)        raw mode (RAW = 1)
======= ======== ============================= ===================================
4:0     CHAR     character code (table below)  segments e..a
6:5     \-       kept, not shown               segments g, f
7       DP       decimal point                 decimal point
8       COMMA    comma                         comma
14:9    \-       0                             0
15      RAW      0                             1
31:16   \-       0                             0
======= ======== ============================= ===================================

Raw mode shows bits 8..0 on ``anode_o[8:0]`` as they are (bit 0 = a ... bit 6 = g, bit 7
DP, bit 8 comma) and is never blanked. Decoded mode shows ``{COMMA, DP, segments(CHAR)}``,
unless leading-zero blanking blanks the entry, which then shows 0 on every anode (no
segment, no comma).

Character table
---------------

Codes 0x00 .. 0x0F are pundit_calc's display codes (its 4-bit code zero-extended shows
the same), with the listings' segment table for the digits and the minus. Segments are
given as {g,f,e,d,c,b,a}.

==== ===== ========= ==== ========= =========
code shows {g..a}    code shows     {g..a}
==== ===== ========= ==== ========= =========
0x00 0     0111111   0x10 A         1110111
0x01 1     0000110   0x11 b         1111100
0x02 2     1011011   0x12 C         0111001
0x03 3     1001111   0x13 d         1011110
0x04 4     1100110   0x14 E         1111001
0x05 5     1101101   0x15 F         1110001
0x06 6     1111101   0x16 H         1110110
0x07 7     0100111   0x17 L         0111000
0x08 8     1111111   0x18 n         1010100
0x09 9     1101111   0x19 o         1011100
0x0A blank 0000000   0x1A O         0111111
0x0B blank 0000000   0x1B P         1110011
0x0C blank 0000000   0x1C r         1010000
0x0D blank 0000000   0x1D t         1111000
0x0E minus 1000000   0x1E U         0111110
0x0F blank 0000000   0x1F blank     0000000
==== ===== ========= ==== ========= =========

The letter O (0x1A) looks like the digit 0 but is a letter: it is never blanked. The
letters include the hexadecimal digits A, b, C, d, E, F and spell these messages (grid
GRIDS-1 at the left):

============ ========================== ==========================================
message      codes, left to right       meaning
============ ========================== ==========================================
``Error``    14 1C 1C 19 1C             error (overflow, divide by zero, bad entry)
``OFL``      1A 15 17                   overflow
``UFL``      1E 15 17                   underflow
``Lo bAt``   17 19 0F 11 10 1D          low battery
``no PAPEr`` 18 19 0F 1B 10 1B 14 1C    printer out of paper
``HALt``     16 10 17 1D                sequencer halted
============ ========================== ==========================================

Leading-zero blanking
---------------------

With the active LZB_EN set, zeros to the left of the number are not shown. Grid GRIDS-1
is the most significant, grid 0 the least. Call an entry *passable* when it is decoded, DP
is 0 and CHAR is 0x00, the minus 0x0E or a blank code (0x0A .. 0x0D, 0x0F, 0x1F). Entry k
is blanked when all of these hold:

* LZB_EN (active) is 1 and k is not 0;
* entry k is decoded, CHAR = 0x00 and DP = 0;
* every entry left of it (k+1 .. GRIDS-1) is passable.

So the run of blanked zeros stops at the first digit 1..9, letter, raw entry or decimal
point; a minus or a blank inside the run is shown as written and does not stop it, which
suits a sign in a fixed leftmost grid. Grid 0 is never blanked, so all zeros show a single
0. A blanked entry's comma is not shown either. Examples, GRIDS = 8, entries left to
right (``_`` is a blank grid):

============================ ========================== ====================================
entries (grid 7 .. grid 0)   shown                      why
============================ ========================== ====================================
0 0 0 0 0 0 0 0              ``_ _ _ _ _ _ _ 0``        grid 0 is never blanked
0 0 0 1 2 0 0 5              ``_ _ _ 1 2 0 0 5``        zeros after the first 1 stay
0 0 0 0 0 0. 2 5             ``_ _ _ _ _ 0. 2 5``       the decimal point stops the run
0 0 0 0 0 0 0 0.             ``_ _ _ _ _ _ _ 0.``       DP on grid 0
minus 0 0 0 0 4 2 0          ``- _ _ _ _ 4 2 0``        minus shown, zeros after it blanked
0 0 0 E r r o r              ``_ _ _ E r r o r``        a letter stops the run
0 0, 0 0 0, 0 0 1            ``_ _ _ _ _ _ _ 1``        commas of blanked zeros not shown
0 0 1, 0 0 0, 0 0            ``_ _ 1, 0 0 0, 0 0``      commas after the first digit shown
0 0 0 0 0 O F L              ``_ _ _ _ _ O F L``        letter O is not a zero
raw 0 0 0 0 0 0 7            ``raw 0 0 0 0 0 0 7``      a raw entry stops the run
any, LZB_EN = 0              as written
============================ ========================== ====================================

Filament driver
---------------

FIL_TIME holds the half period H (2 .. 65,535 clocks) and the dead time D (1 .. H-1
clocks). A period lasts 2H clocks, counted from its first edge:

::

   clock       | 0 .. D-1   | D .. H-1   | H .. H+D-1 | H+D .. 2H-1 | next period
   fil_a_o     | 0          | 1          | 0          | 0           | 0
   fil_b_o     | 0          | 0          | 0          | 1           | 0
               |<--dead D-->|<--H - D--->|<--dead D-->|<---H - D--->|

Each output is high H - D clocks per period; every rising edge follows at least D
clocks with both low; the two are never high together. The active H and D load from
FIL_TIME at each period's first edge, so a write takes effect at the next period. A write
of FIL_CTRL that clears FIL_EN, accepted at edge E, drives both low from edge E+1; one that
sets it while the driver is off makes E+1 the first edge of a period (dead time first, so
even a quick off-on keeps both low for more than D clocks). After reset: off, H = 10,000,
D = 200, that is 20 kHz with 0.5 us dead time once enabled.

Register map
------------

Byte addresses in the 4 KiB window; every register is one 32-bit word. Fields not listed
read 0 and are ignored on write. "Next frame" means the field takes effect at the next
frame boundary through its active copy.

.. list-table::
   :header-rows: 1
   :widths: 10 13 9 10 10 48

   * - address
     - register
     - bits
     - field
     - access
     - meaning, reset value
   * - 0x000
     - CTRL
     - 0
     - SCAN_EN
     - R/W
     - scanner enable, at once; 0
   * -
     -
     - 1
     - LZB_EN
     - R/W
     - leading-zero blanking, next frame; 0
   * - 0x004
     - STATUS
     - 0
     - SWAP_PENDING
     - R
     - a SWAP waits for the frame boundary; 0
   * -
     -
     - 1
     - FRONT
     - R
     - the bank in front; 0
   * -
     -
     - 2
     - SCANNING
     - R
     - the scanner is running frames; 0
   * -
     -
     - 3
     - FIL_RUNNING
     - R
     - the filament driver is running; 0
   * -
     -
     - 11:8
     - GRID
     - R
     - the current slot's grid, 0 while idle; 0
   * -
     -
     - 20:16
     - GRIDS
     - R
     - the GRIDS parameter
   * - 0x008
     - COMMAND
     - 0
     - SWAP
     - W
     - 1: swap the banks at the next frame boundary; reads return 0
   * - 0x00C
     - IRQ_EN
     - 1:0
     - IRQ_EN
     - R/W
     - per-cause enable, bit 0 SWAP, bit 1 FRAME; 0
   * - 0x010
     - IRQ_CAUSE
     - 0
     - SWAP
     - R/W1C
     - set at the edge at which a swap happens; 0
   * -
     -
     - 1
     - FRAME
     - R/W1C
     - set at the first edge of every frame; 0
   * - 0x020
     - PRESCALE
     - 15:0
     - PRESCALE
     - R/W
     - clocks per tick minus one, 1 .. 65,535, next frame; 99
   * - 0x024
     - SLOT
     - 11:0
     - SLOT_LEN
     - R/W
     - ticks per slot, next frame; 320
   * -
     -
     - 27:16
     - BLANK_LEN
     - R/W
     - blanking ticks per slot, next frame; 32
   * - 0x028
     - BRIGHT
     - 11:0
     - BRIGHT
     - R/W
     - on-time in ticks, 0 .. 4,095, clamped to SLOT_LEN - BLANK_LEN, next frame; 288
   * - 0x030
     - FIL_CTRL
     - 0
     - FIL_EN
     - R/W
     - filament drive enable, at once; 0
   * - 0x034
     - FIL_TIME
     - 15:0
     - HALF
     - R/W
     - half period in clocks, next period; 10,000
   * -
     -
     - 31:16
     - DEAD
     - R/W
     - dead time in clocks, next period; 200
   * - 0x100 + 4k
     - BACK[k]
     - entry
     - \-
     - R/W
     - back-bank entry k, k < GRIDS; 0x0000_000F
   * - 0x140 + 4k
     - FRONT[k]
     - entry
     - \-
     - R
     - front-bank entry k, k < GRIDS; 0x0000_000F

Reset words: CTRL 0x0000_0000, STATUS 0x000C_0000 at GRIDS = 12 (GRIDS in bits 20:16),
IRQ_EN 0, IRQ_CAUSE 0, PRESCALE 0x0000_0063, SLOT 0x0020_0140, BRIGHT 0x0000_0120,
FIL_CTRL 0, FIL_TIME 0x00C8_2710. A read returns the register copy (what was last
written), not the active copy; STATUS shows the state in the accepting clock.

Refused accesses
----------------

ERR, with no side effect at all, answers:

* any address not in the map: the gaps, and BACK[k] or FRONT[k] with k >= GRIDS;
* any write whose ``wb_sel_i`` is not 1111 (reads ignore ``wb_sel_i``);
* a write to STATUS or to FRONT[k] (read-only);
* a write to BACK[k] while SWAP_PENDING is set;
* a write to COMMAND with SWAP = 1 while SWAP_PENDING is set;
* a write to PRESCALE with PRESCALE = 0;
* a write to SLOT with BLANK_LEN = 0 or SLOT_LEN - BLANK_LEN < 64 (as unsigned values,
  so SLOT_LEN <= BLANK_LEN is refused too);
* a write to FIL_TIME with DEAD = 0 or DEAD >= HALF.

"While SWAP_PENDING is set" means in the accepting clock. Everything else is answered with
ACK: reads of every mapped register, COMMAND included, and writes of the writable fields.

Interrupts
----------

Two causes, SWAP (bit 0) and FRAME (bit 1), follow the family's convention: sticky, set
at the edge of their event, cleared by writing 1 to their IRQ_CAUSE bit; a set at the same
edge as a clear wins. ``irq_o`` loads at every edge OR over (IRQ_CAUSE AND IRQ_EN) as it
was before that edge, so it rises one clock after a cause sets (or its enable is written)
and falls one clock after the clear.

Reset state
-----------

A clock edge with ``rst_i`` high puts the block in this state, and holds it while
``rst_i`` stays high:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - state
     - after reset
   * - outputs
     - ``grid_o``, ``anode_o``, ``fil_a_o``, ``fil_b_o``, ``irq_o``, ``wb_ack_o``,
       ``wb_err_o``, ``wb_dat_o`` all 0
   * - registers
     - reset values of the map; active copies equal to them
   * - display memory
     - both banks blank (0x0000_000F), bank 0 in front, no swap pending
   * - scanner
     - idle, prescaler, tick counter and slot 0; anode pattern register 0
   * - filament driver
     - off, period counter 0, active H and D at their reset values

Cycle model
-----------

The reference model can follow these rules clock by clock. Values on the right are those
of the clock before the edge; everything updates at the edge together. P_a is the active
PRESCALE plus one; S_a, B_a, ON_a and LZB_EN are the active copies of SLOT_LEN,
BLANK_LEN, the clamped on-time and CTRL.LZB_EN.

::

   frame_last  = run & pre == P_a-1 & tick == S_a-1 & slot == GRIDS-1
   boundary    = !run | !SCAN_EN | frame_last
   frame_start = SCAN_EN & (!run | frame_last)
   swap        = boundary & SWAP_PENDING

   at each edge:
     if boundary:     active copies <= register copies
     if swap:         FRONT <= !FRONT; SWAP_PENDING <= 0; cause SWAP <= 1
     if frame_start:  cause FRAME <= 1; run <= 1; pre, tick, slot <= 0
     elif !SCAN_EN:   run <= 0; pre, tick, slot <= 0
     elif run:        pre <= pre+1, or 0 when pre == P_a-1, and then
                      tick <= tick+1, or 0 when tick == S_a-1, and then slot <= slot+1
     if run & pre == 0 & tick == 0:  pattern_q <= pattern(slot)      (pattern_load)

   outputs in a clock (from the state in that clock):
     lit     = run & B_a <= tick < B_a + ON_a
     grid_o  = lit ? 1 << slot : 0
     anode_o = lit ? pattern_q : 0

   filament:
     fil_last = frun & fcount == 2*H_a - 1
     pstart   = FIL_EN & (!frun | fil_last)
     at each edge: if pstart: frun <= 1; fcount <= 0; H_a, D_a <= FIL_TIME
                   elif !FIL_EN: frun <= 0; fcount <= 0
                   else fcount <= fcount + 1
     fil_a_o = frun & D_a <= fcount < H_a
     fil_b_o = frun & H_a + D_a <= fcount < 2*H_a

   pattern(k): 0 if entry k is blanked (leading-zero blanking), entry bits 8..0 if raw,
               {COMMA, DP, segments(CHAR)} otherwise, from the front bank and active LZB_EN

Host accesses act at their accepting edge as the register map says; SCAN_EN, FIL_EN,
SWAP_PENDING, the causes and IRQ_EN are written there directly.

Verification plan
-----------------

A C++ Verilator harness at the ``pundit_vfd`` top with a Wishbone bus-functional model
like pundit_calc's, a tube capture (per clock: which grid is on, the anode pattern, the
filament legs) and a reference model written from this chapter; named seeds; random
initial state; assertions on; GRIDS = 2, 12 and 16. The checks, by group:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - group
     - checks
   * - registers
     - every reset word; write and read back of every writable field, also mid-frame (the
       register copy, not the active one); unlisted bits read 0; COMMAND reads 0; STATUS
       fields against the model in the accepting clock
   * - refused accesses
     - each kind in the list, read and write as applicable: ERR, ``wb_dat_o`` 0, and no
       change anywhere (registers, both banks, pending, causes, outputs)
   * - bus
     - one ACK or ERR per transfer, one wait state, back-to-back block cycles, no response
       without CYC and STB, the cycle-abort rule with CYC dropped in the response clock
   * - scan timing
     - over many frames and random legal settings: every grid's on-time ON*P clocks and
       equal in a frame, on-start at B*P after its slot's first edge, slot order 0 ..
       GRIDS-1, frame period GRIDS*S*P with no jitter; minimum settings (P = 2, B = 1,
       S = 65) and large ones; BRIGHT 0 (never on), S - B and above (clamp)
   * - outputs off
     - no grid or anode in blanking, in the off part of a slot, while disabled and during
       reset; never two grids; ``anode_o`` equals the lit grid's pattern and is 0 whenever
       no grid is on
   * - take effect
     - PRESCALE, SLOT, BRIGHT and LZB_EN written mid-frame change nothing until the next
       frame's first edge; a write accepted at a boundary edge waits one more frame
   * - enable, disable
     - disable at random clocks: outputs off from the edge after the accepting edge;
       re-enable starts slot 0 with blanking at the edge after acceptance
   * - bank swap
     - pending flag, swap exactly at the boundary, FRONT flips, SWAP cause and ``irq_o``
       one clock later; every captured frame matches one bank only; BACK writes and a
       second SWAP refused while pending; swap one edge after the command while disabled
   * - decoder
     - every code 0x00 .. 0x1F with DP and comma in every grid; random raw entries; the
       leading-zero examples of this chapter and random entries against the model, with
       LZB_EN 0 and 1
   * - filament
     - period 2H, each leg high H - D, dead time D before every rising edge, never both
       high; FIL_TIME change at the next period; off from the edge after a clear's
       accepting edge; quick off-on; minimum H = 2, D = 1
   * - interrupts
     - per-cause enables, write-one-to-clear, set winning over a clear at the same edge,
       ``irq_o`` one clock after cause or enable
   * - reset in operation
     - reset mid-slot, with a swap pending and with the filament running: outputs 0 at the
       reset edge, the reset state afterwards, also in the first clock after a one-clock
       reset

Test plan: one row per situation a user of the tube relies on, each a labelled cover point
in ``tests/vfd/checkers/pvfd_cover_points.sv`` (the label is the row's name) that
``make coverage-vfd`` requires hit, and the tests that hit it at one GRIDS or more (from
the per-test coverage files of that run; random_* is one or more of the random tests).

.. list-table::
   :header-rows: 1
   :widths: 27 45 28

   * - cover point
     - situation
     - tests
   * - c_reset_in_operation
     - a reset edge while scanning with the filament running
     - reset_in_operation, reset_state_at_once, reset_words, random_*
   * - c_refused_unmapped
     - an access to an unmapped address answered ERR
     - bus_rules, refused_accesses, random_*
   * - c_refused_partial_select
     - a write with ``wb_sel_i`` not 1111 to a mapped word answered ERR
     - refused_accesses, random_*
   * - c_refused_read_only
     - a write to STATUS or FRONT[k] answered ERR
     - bus_rules, refused_accesses, random_*
   * - c_refused_timing_value
     - an illegal PRESCALE, SLOT or FIL_TIME value answered ERR
     - refused_accesses
   * - c_refused_while_pending
     - a BACK write or a second SWAP while SWAP_PENDING answered ERR
     - refused_accesses, swap_pending_refusals, random_*
   * - c_back_to_back
     - two requests two clocks apart (a block transfer, one per two clocks)
     - blanking, brightness, bus_rules, character_codes and 21 more, random_*
   * - c_cycle_abort
     - CYC dropped in the response clock
     - bus_rules
   * - c_bright_zero
     - a frame starting with the on-time 0 (BRIGHT 0)
     - brightness
   * - c_bright_one
     - a grid lit with the on-time one tick
     - brightness, scan_extremes, random_quartz
   * - c_bright_clamped
     - a grid lit with BRIGHT above S - B, clamped to S - B
     - blanking, brightness, character_codes, enable_disable and 9 more, random_*
   * - c_bright_largest
     - a grid lit with BRIGHT 4,095
     - blanking, brightness, character_codes, enable_disable and 8 more
   * - c_blank_shortest
     - a grid lit after the shortest blanking, B = 1
     - blanking, character_codes, interrupts, leading_zero_examples and 7 more, random_*
   * - c_blank_longest
     - a grid lit after the longest blanking of its slot, B = S - 64
     - blanking, character_codes, enable_disable, interrupts and 8 more, random_*
   * - c_timing_smallest
     - a grid lit at the smallest timing, P = 2, S = 65, B = 1
     - blanking, character_codes, interrupts, leading_zero_examples and 7 more, random_saffron
   * - c_slot_longest
     - a grid lit in the longest slot, S = 4,095
     - scan_extremes
   * - c_prescale_largest
     - a grid lit with the widest prescaler, P = 65,536
     - scan_extremes
   * - c_write_at_boundary
     - a PRESCALE, SLOT, BRIGHT or CTRL write accepted at a frame's boundary edge
     - lzb_takes_effect_at_boundary, take_effect_at_boundary, random_saffron
   * - c_disable_while_lit
     - SCAN_EN cleared while a grid is on
     - blanking, enable_disable, leading_zero_examples, leading_zero_random and 5 more, random_*
   * - c_enable_from_idle
     - a frame started from idle by setting SCAN_EN
     - blanking, brightness, character_codes, enable_disable and 17 more, random_*
   * - c_swap_in_every_slot
     - a SWAP accepted in every slot position 0 .. GRIDS-1 of a running frame
     - status_fields, swap_every_phase, random_*
   * - c_swap_at_frame_boundary
     - a SWAP accepted at a frame's boundary edge (it waits a frame)
     - swap_every_phase, random_quartz
   * - c_swap_while_disabled
     - a swap made while the scanner is disabled
     - lzb_takes_effect_at_boundary, register_readback, reset_state_at_once, swap_every_phase and 2 more, random_*
   * - c_every_character
     - every character code 0x00 .. 0x1F loaded into the anode register
     - character_codes, random_*
   * - c_point_and_comma
     - a decoded entry with decimal point and comma loaded
     - character_codes, leading_zero_random, reset_state_at_once, random_*
   * - c_raw_entry
     - a raw entry loaded
     - leading_zero_examples, leading_zero_random, raw_patterns, random_*
   * - c_lzb_zero_blanked
     - a leading zero blanked
     - leading_zero_examples, leading_zero_random, lzb_takes_effect_at_boundary, random_*
   * - c_lzb_stopped_by_point
     - a zero with its decimal point left of every digit shown, ending the run
     - leading_zero_examples, leading_zero_random, random_*
   * - c_lzb_single_zero
     - all zeros with blanking on: grid 0 shows its single 0
     - leading_zero_examples, leading_zero_random, random_*
   * - c_fil_start
     - the filament driver started from off
     - filament_change_at_period, filament_off_on, filament_timing, refused_accesses and 5 more, random_*
   * - c_fil_stop_leg_high
     - FIL_EN cleared while a leg is high
     - filament_change_at_period, filament_off_on, filament_timing, status_fields, random_*
   * - c_fil_quick_off_on
     - FIL_EN set again two clocks after it was cleared
     - filament_off_on
   * - c_fil_smallest
     - the filament running at H = 2, D = 1
     - filament_timing, refused_accesses, random_saffron
   * - c_irq_swap
     - ``irq_o`` from the SWAP cause alone
     - interrupts, swap_while_disabled, random_*
   * - c_irq_frame
     - ``irq_o`` from the FRAME cause alone
     - interrupts, register_readback, random_*
   * - c_set_beats_clear
     - a FRAME clear accepted at the edge of a frame start (the set wins)
     - interrupts, random_*

Bound checkers assert at every clock: ``grid_o`` has at most one bit set; ``anode_o`` is 0
when ``grid_o`` is 0; never ``fil_a_o & fil_b_o``; ``pattern_load`` and ``lit_next`` never
high together; the anode pattern register does not change while a grid is on; the front
bank changes only at a boundary edge; one response per accepted request. The properties of
the proofs below are asserted again, as concurrent assertions, in every test.

Verification
------------

``make test-vfd`` builds ``pundit_vfd`` at GRIDS = 2, 12 and 16 with every bound checker,
assertions on (``--assert``) and random initial state (``--x-initial unique``), and runs
every test on each build with ``+verilator+rand+reset+2`` and the test's named seed. Each
test prints ``PASS vfd.NAME GRIDS=N`` with its measured figures, or ``FAIL`` with the first
failures; the target exits non-zero on any failure. Measured: 29 tests at each of the three GRIDS, 87
``PASS`` lines and no ``FAIL``.

::

   wb_* ──► BFM ──────────► pundit_vfd ──► grid_o, anode_o, fil_a_o, fil_b_o ──► tube capture
             │ same inputs,                 irq_o, wb_ack_o, wb_err_o, wb_dat_o
             ▼ every edge                              │
        reference model ──── every output, every clock ┘ compared

* Harness (``tests/vfd/vfd_harness.*``): a Wishbone B4 classic bus-functional model that
  checks one response per strobe, exactly one wait state, ACK and ERR exclusive, read data
  0 with ERR and the cycle-abort rule; idle clocks drive random requests with CYC or STB
  alone. A bound assertion that fires is a test failure.
* Reference model (``tests/vfd/vfd_model.*``): this chapter's cycle model, register map,
  refusal rules, decoder with leading-zero blanking and filament driver, written from this
  chapter only. It takes every edge with the inputs the BFM drove, and all eight outputs
  are compared with it in every clock from the first reset edge on.
* Tube capture (``tests/vfd/tube_capture.*``): rebuilds what a viewer sees from the ports:
  lit periods (grid, first clock, length, anodes), the dark gap before each, frames as text
  (grid GRIDS-1 at the left, ``_`` for a dark digit, ``.`` and ``,`` for DP and comma), the
  frame period, and each filament leg's pulses with the dead time before them. It flags two
  grids on, anodes with no grid, anodes changing while a grid is on, a grid following
  another with no dark clock, and grids out of order.

Timing tests compare the capture with this chapter's formulas (grid k on from B*P clocks
after its slot's first edge, for ON*P clocks), not with the model, so each feature is
checked twice.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - tests
     - checks
   * - reset_words, register_readback, status_fields, readback_while_scanning
     - every reset word, also after a reset in operation; walking ones and random words
       in every writable field, unlisted bits 0; BACK and FRONT around a swap; COMMAND
       reads 0; STATUS in the accepting clock (through the model), every GRID value seen;
       PRESCALE, SLOT, BRIGHT and CTRL read back at once when written mid-frame
   * - refused_accesses
     - every kind of refusal of the list, idle and while scanning with the filament on:
       ERR, data 0, and every readable word and both banks unchanged; the legal edges of
       each rule acknowledged
   * - bus_rules
     - back-to-back block writes and reads (a refused one in the middle), one transfer
       per two clocks; CYC dropped in the response clock with STB kept or not: the
       write stands, no response follows
   * - brightness, blanking, scan_reset_figures, scan_extremes
     - BRIGHT 0 (never on), 1, 63, S-B-1, S-B and 4,095 (clamped); B = 1 .. 200; the reset
       timing; P = 2, B = 1, S = 65; S = 4,095 with B = 1 and B = 4,031; P = 65,536
   * - take_effect_at_boundary, lzb_takes_effect_at_boundary
     - PRESCALE, SLOT, BRIGHT and LZB_EN written in a frame, one edge before its
       boundary, at it and one after: each frame follows the writes accepted before its
       first edge
   * - enable_disable
     - disable at random clocks: nothing lit from the edge after the accepting one; each
       enable starts slot 0 with its blanking; setting SCAN_EN again changes nothing
   * - character_codes, raw_patterns
     - codes 0x00 .. 0x1F in every grid with each DP and comma combination, against the
       character table; all 512 raw patterns with LZB_EN 0 and 1
   * - leading_zero_examples, leading_zero_random
     - this chapter's examples (GRIDS 12 and 16 with leading zeros added; GRIDS 2 has
       two-grid cases of the same rules), read as text; 60 random contents against the
       model's decoder
   * - swap_every_phase, swap_pending_refusals, swap_while_disabled
     - a SWAP accepted at every clock of a frame (GRIDS 2) or of its first and last slot
       and 64 random ones (GRIDS 12, 16; every clock at every GRIDS is the proof's, below):
       the swap lands on the next frame edge, FRONT flips, and every frame shows one bank
       only; refusals while pending; the swap one edge after the command while idle, with
       ``irq_o`` one clock after the cause
   * - filament_timing, filament_change_at_period, filament_off_on
     - H, D from (2, 1) to (65,535, 65,534): rise times, H - D high, D dead before every
       rise; FIL_TIME at the next period; clear at random clocks, quick off-on
   * - interrupts
     - FRAME and SWAP causes, per-cause enables, write-one-to-clear, a clear at a frame's
       first edge losing to the set, ``irq_o`` one clock after cause or enable
   * - reset_in_operation, reset_state_at_once
     - reset of one to three clocks with a grid on, a swap pending and the filament
       running: every output 0 after each reset edge, the reset state after; a one-clock
       reset with a lit grid showing every segment: STATUS read in the first clock after
       it, and no swap or cause afterwards
   * - random_quartz, random_saffron, random_tundra
     - 400,000 clocks of random contents, settings, swaps, enables, resets and any access
       at all, against the model every clock; equal on-times in every whole frame

Bound checkers, in test builds only:

========================= =====================================================================
checker                   asserts
========================= =====================================================================
``pcom_wb_checker``       (``tests/common/checkers/``, for every block with ``pcom_wb_front``):
                          ``req`` as the bus defines it; one response per request, in the next
                          clock, none without one; ERR exactly for ``refuse``; ``wb_dat_o`` as
                          loaded and held; no response after an edge with CYC low; reset
``pvfd_port_checker``     at most one grid; no anode without a grid; anodes stable while a
                          grid is on; grids switch only through a dark clock; filament legs
                          never both high, never one the clock after the other; outputs 0
                          after a reset edge
``pvfd_scan_checker``     ``pattern_load`` and ``lit_next`` exclusive; the load in a dark clock;
                          ``lit_next`` is the next clock's grid; the lit grid is ``grid_idx``;
                          swap and frame start only at a boundary; front bank and FRONT change
                          only at a swap; active copies legal and changed only at a boundary;
                          the anode pattern register 0 after a reset edge
``pvfd_formal_twins``     every property of the proofs below as a concurrent assertion, on the
                          same shadow (``pvfd_formal_shadow``) and at every timing the tests
                          use; and every lit clock showing the frame's bank, at the ports
``pvfd_cover_points``     the test plan's cover points (not assertions)
========================= =====================================================================

Measured at every GRIDS: reset timing on-time 28,800 clocks, dark gap between grids 3,200,
frame 64,000 / 384,000 / 512,000 clocks at GRIDS 2 / 12 / 16; at P = 3, S = 100, B = 10
on-times 0, 3, 189, 267, 270 and 270 clocks for BRIGHT 0, 1, 63, 89, 90 and 4,095;
filament at reset values period 20,000 clocks, each leg high 9,800, dead time 200.

Ten one-line faults planted in copies of the RTL (GRIDS = 12) were each caught by the
tests of their feature, also with the model comparison switched off: the anode register
loading while lit, a swap without a boundary, leg A overlapping leg B, no dead time before
leg B, the on-time clamp one short, blanking ignoring the entries to the left, BACK writes
allowed while pending, refused writes taking effect, active copies loaded every clock, and
a clear winning over a set.

Proofs
~~~~~~

``make formal-vfd`` runs every task of ``tests/vfd/formal/*.sby``, one property each, with
SymbiYosys and ABC's PDR in prove mode (unbounded): a PASS holds for every state reachable
from reset. Each harness assumes only that its first clock is in reset (and, where the
table says so, its timing values); the props modules are bound into the design and read its
registers by name. Measured: 124 tasks, 124 ``PASS``; the longest took 81 s
(``fil_dead_time``), 739 s summed over the tasks' wall-clock times.

.. list-table::
   :header-rows: 1
   :widths: 12 38 50

   * - file
     - harness (free inputs)
     - properties (one task each, at GRIDS 2, 12 and 16 unless said)
   * - swap.sby
     - the whole block; the bus free (any address, select, data and strobe in every clock)
     - ``swap_only_at_boundary``: the banks exchange roles only at a boundary edge, with a
       SWAP accepted before it; ``swap_at_first_boundary``: and at the first such edge,
       whatever clock the SWAP was accepted in; ``pending_is_request``: SWAP_PENDING is the
       SWAP accepted and not yet made; ``swap_moves_no_entry``: no write changes the bank
       in front; ``decoder_reads_front``: the decoder's entries are the bank in front;
       ``load_takes_decoder``: the anode pattern register takes the decoder's pattern of
       the slot's grid; ``front_fixed_in_frame``: the bank in front at a frame's first clock
       stays in front to its end; ``pattern_from_frame_bank``: in a running frame, outside a
       slot's first clock, the anode pattern register holds a pattern of that bank (with
       ``dark_in_slot_first_clock`` and ``anode_is_pattern`` below: every lit clock of a
       frame shows that bank)
   * - drive.sby
     - the whole block; the bus free
     - ``grid_one_hot``; ``dark_in_slot_first_clock``; ``no_anode_without_grid``;
       ``anode_is_pattern`` (a lit grid shows the pattern register); ``anodes_stable_while_lit``; ``pattern_changes_in_dark`` (the
       pattern register changes only at an edge between two dark clocks);
       ``reset_outputs_off`` (grids, anodes, legs and ``irq_o`` 0 after a reset edge);
       ``disabled_outputs_off`` (dark in every clock after one with SCAN_EN 0);
       ``fil_legs_exclusive``; ``fil_off_while_disabled``
   * - host.sby
     - the whole block; the bus free
     - ``refusal_rules`` (ERR exactly for the refused accesses of this chapter's list);
       ``refused_no_side_effect`` (after an ERR every register and both banks unchanged, no
       swap pending set, no cause cleared); ``active_only_at_boundary``;
       ``active_load_at_boundary`` (PRESCALE, SLOT and LZB_EN active copies take the
       register copies of the clock before); ``banks_frozen_while_pending``;
       ``fil_time_at_period_start`` (the active H and D change only at a period's first
       edge, to FIL_TIME as it was); ``cause_at_event``; ``irq_follows_causes``
   * - scan.sby
     - ``pvfd_scan`` and ``pvfd_anode`` (``pvfd_formal_scan_top``); SCAN_EN and the decoded
       pattern free; P = 2, S = 65, B = 1 and ON 0, 1 or 64 ticks (never on, the shortest,
       S - B), one task per ON
     - ``blanking_dark`` (no grid and no anode in a blanking interval);
       ``grid_is_slot_grid``; ``grid_only_in_window`` (a grid is on only in ticks B ..
       B+ON-1 of its slot); ``grid_on_in_window`` (and in all of them);
       ``grid_switch_through_dark``
   * - fil.sby
     - ``pvfd_fil`` (``pvfd_formal_fil_top``); FIL_EN free; FIL_TIME free in every clock
       within H = 2 .. 7, 1 <= D < H
     - ``fil_dead_time``: every rising edge of a leg follows at least D clocks with both
       legs low, D of its period (one task, the driver has no GRIDS)

What was constrained, and why: the whole-block harnesses constrain nothing, so a SWAP is
requested in every clock of every frame at every timing, legal or refused. The lit window
and the dead time compare the scanner's and the driver's counters with the timing values;
PDR's clauses over register bits cannot hold such a comparison between two registers, and
those tasks did not finish on the whole block (time-outs at 300 and 900 s, also with the
host's timing writes held to the smallest values). They are proved on the units with the
timing at the smallest values this chapter allows (and the brightness extremes), where the
comparisons are against constants. The same properties run as concurrent twins in every
test at every timing the tests use. The on-time clamp ``min(BRIGHT, S - B)`` of the active
copy is not proved, for the same reason; the reference model checks its effect in every
clock. Three faults planted in a copy each made their property fail: a swap without a
boundary (``swap_only_at_boundary``), no dead time before leg B (``fil_dead_time``) and the
decoder reading the back bank (``decoder_reads_front``).

Coverage, cover points, mutants, gate level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage-vfd`` rebuilds the three test binaries with ``--coverage-line
--coverage-user``, runs ``make test-vfd`` with them and judges the merged data
(``tests/coverage/cov_report.py``) over the files of ``rtl/vfd/files.f``; the point-free
files (package, interfaces, top) are listed with their reasons in
``tests/vfd/coverage_exclusions.txt``. Measured: ``PASS coverage.vfd``, lines 273 of 273
(100.0%), branches 79 of 80 (98.8%), 36 of 36 cover points hit, 7 files with points and 8
point-free, the 87 test runs (29 tests at three GRIDS) all passing; the one branch missed is
the unreachable one below.

``make mutants-vfd`` applies each of the 30 one-line faults of ``tests/vfd/mutants.tsv``
(deliberate test bugs, drawn once with ``shuf`` across the units, 15 control and 15
datapath) to a copy of the tree and runs the named test at GRIDS 12. Measured: ``PASS
mutants.vfd killed=30/30 waived=0 equivalent=0``; 29 first by a test comparison (the
lock-step model or the test's own check), vfd25 (back-bank writes landing in the front bank)
first by a bound checker. Tests added for the table: ``readback_while_scanning`` (a read
returning the active copy) and ``reset_state_at_once`` (the filament's and the pending
swap's reset, and with a lit tube the ``anode_o`` register's). A first run left vfd01,
vfd16, vfd17 and vfd30 alive: their named tests showed a blank tube or no reset in
operation; they now name tests that do.

``make gls-vfd``, after ``make pnr-vfd``, compiles the flow's synthesized netlist of that
run (``1_synth.v``, or ``1_2_yosys.v``) with the platform's standard-cell models in Icarus
and runs ``flow/vfd/pvfd_gls_tb.sv`` from X: reset for four clocks, then every output must
be known and every grid, anode and filament output 0, and stay known throughout; Wishbone
reads of STATUS and SLOT; writes of the timing (P = 2, S = 67, B = 3, BRIGHT 10), all 16
entries, a SWAP and SCAN_EN; one whole frame checked at the ports clock by clock against
this chapter's timing and character table; one filament period train (H = 6, D = 2); the
disable. Measured on the netlist of the layout run below: ``PASS gls-vfd`` (``1_2_yosys.v``;
that run's flow writes no ``1_synth.v``). Icarus ignores the edge-sensitive timing paths of
the flop models, so the run is zero-delay.

Not covered, or weaker than the rest:

* The ``else`` arm of ``pvfd_scan.sv`` line 72 (``else if (running)``: enabled and idle)
  cannot be reached, since enabled and idle is a frame start; the exclusion format names a
  source line, whose other points are hit, so this arm stays a counted miss.
* The proofs' timing restrictions above; in particular the lit window and the dead time are
  proved at the smallest timing only, and the on-time clamp not at all.
* PDR's run time is not predictable: stated at the ports (every lit clock shows a pattern
  tagged with the frame's bank), the bank rule proved in 7 s at GRIDS 2 once and did not
  finish in 300 s after an unrelated change to the shadow, so it is proved through the
  pattern register in three properties and checked at the ports by its twin
  (``a_frame_one_bank``) in every test. With a swap planted outside the boundary, the
  port-level form also timed out rather than failing (``swap_only_at_boundary`` failed).

Physical
--------

``make pnr-vfd`` takes the block through the stock OpenROAD flow scripts on ASAP7 with
``flow/vfd/config.mk`` and ``flow/vfd/constraint.sdc``, in ``build/pnr-vfd``. Like pundit_calc's
``make pnr`` it is not one of the per-landing checks, and it passes only on the figures it
reads from the finished run (setup and hold slack, router DRC count, unrouted nets), not on
the flow's exit status.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - setting
     - value
   * - configuration
     - GRIDS = 16 (``PVFD_GRIDS``): the widest decoder, bank muxes and grid outputs
   * - clock
     - ``clk_i``, 2500 ps (400 MHz); setup at the slow corner WC, hold at the fast corner BC
   * - port delays
     - on every input but the clock, reset included, and on every output: latest arrival
       (``-max``) 500 ps, a fifth of the period; earliest arrival (``-min``) 0 ps at the
       inputs, as the partner's flop in the same clock may change right after the edge, and
       -30 ps at the outputs, which must hold 30 ps past the edge for the receiving flop's
       hold (the platform's DFFHQNx1 needs up to about 30 ps at the fast corner); no timing
       exceptions
   * - synthesis
     - slang front end, ``-noabc``, the platform's adder map emptied, as for pundit_calc
   * - floorplan
     - standard cells only (the display memory is 320 flops); a square core at 40%
       utilisation of the synthesized area, placement density 0.6

One run of ``make pnr-vfd`` under these port delays, ``-min`` included, on the version 1.0
RTL, to the end. Its verdict line: ``setup WC +1092.2 ps, hold BC +12.0 ps, DRC 0, unrouted
nets 0 of 6021, cells 6064 synthesized, 6400 laid out``, then ``PASS pnr-vfd``; each worst
slack is the worst over both corners, the corner named that of its worst path. Figures from
the flow's final reports (``6_finish.rpt``, the stage metrics, the clock-tree stage's,
detailed router's and antenna checker's logs), with extracted parasitics:

============================== ==============================================
figure                         value
============================== ==============================================
worst setup slack, WC          +1092.2 ps (minimum period 1407.8 ps, 710.3 MHz)
register to register, WC       +1094.8 ps
worst hold slack, BC           +12.0 ps
register to register, BC       +45.2 ps
setup and hold violations      0 and 0
hold buffers                   178, after clock-tree synthesis; none after global route
router DRC violations          0 after the last of 5 iterations
antenna violations             0
nets routed                    6,021 of 6,021 (global and detailed route)
standard cells                 6,064 synthesized; 6,400 laid out (620 flops, 398 tap
                               cells), 772 um^2 at 41.7% of a 1,852 um^2 core
============================== ==============================================

The worst setup path starts at ``wb_dat_i[25]`` (500 ps input delay) and runs through three
hold buffers and its input buffer, the register unit's check of a written filament timing
(the dead time against the half period), the refusal and the write grant, to a back-bank
entry (``u_dmem.banks_q[235]``). The worst register-to-register setup path starts at the
front-bank select and ends at the anode pattern register: the bank mux over every entry,
the leading-zero chain and the grid's entry select. The worst hold path is ``wb_dat_i[7]``
(0 ps earliest arrival) through a hold buffer, its input buffer and a placement buffer to
the prescaler register (``u_regs.prescale_q[7]``): an input may change at the edge while
the clock reaches the flops about 70 ps later at the fast corner, so the hold repair pads
the short input paths. Register to register, it is the anode pattern register to the
``anode_o`` flop. The 1.0 release run of ``make pnr-vfd``, before the port ``-min`` delays,
gave +1098.9 ps setup and +45.0 ps hold with 6,222 cells laid out. ``make gls-vfd`` on this
run's synthesized netlist (6,064 cells): ``PASS gls-vfd`` (see Verification). Not run: a
layout at GRIDS = 2 or 12.
