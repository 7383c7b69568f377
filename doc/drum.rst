pundit_drum 1.1: print-drum timing sequencer
============================================

``pundit_drum`` drives the print mechanism of a printing calculator: a drum that turns
continuously with a ring of characters for every column, one hammer solenoid per column,
a ribbon colour shift, a paper feed and the drum motor. The host loads a line into one of
two line-buffer banks and queues it; the block starts the motor, follows the drum position
from its two sensors, fires each column's hammer when that column's character passes
under it, pulses the feed and takes the next line on the next revolution. It is a
companion block of pundit_calc and follows the family's conventions (see *Companion
blocks: shared conventions and cells*). Its files are under ``rtl/drum/``, listed in
``rtl/drum/files.f``; the package ``pdrum_pkg`` holds every constant named here. This
chapter is version 1.1 of the block: version 1.0 with a line reported done only when no
check can still show a pulse it was struck from to be extra or wrongly numbered, printing
started only from a counted, fully checked revolution, and START refused with interval
checks that could miss a pulse (*The mechanism*). The verification and physical sections
give what was run on it.

The mechanism
-------------

::

                 ┌──────────── print drum, one ring of characters per column ────────────┐
   motor_o ────►[motor driver]────► drum motor            turns continuously while on
   tp_i    ◄──── timing sensor                            one pulse per character position
   rp_i    ◄──── reset sensor                             one pulse per revolution, at position 0
   hammer_o[k]─►[solenoid driver]─► hammer of column k    presses paper and ribbon on the drum
   color_o ────►[solenoid driver]─► ribbon shift          red half of the ribbon while on
   feed_o  ────►[solenoid driver]─► paper feed            advances the paper one line

Every output is a logic-level, active-high flop; the solenoid and motor drivers (with their
flyback diodes) are on the board. ``tp_i`` and ``rp_i`` are high while the sensor sees its
mark; both are asynchronous.

* The drum carries POSITIONS characters per ring (POSITIONS <= 16, a register). The
  timing sensor pulses once per character position, the reset sensor once per revolution.
  The tracker numbers the timing pulses from the reset pulse, so the reset pulse's
  filtered edge must come after that of the last position's timing pulse and no later
  than that of position 0.
* A hammer struck at the right moment prints that column's character. The strike lands
  a fixed mechanical time after the timing pulse, so each hammer goes on DELAY clocks
  after the filtered timing-pulse edge and stays on for ON_TIME clocks.
* Every solenoid draws its peak current while on; MAX_SIMUL caps how many pulse timers
  (so how many hammers) are busy at once, those still running from earlier timing pulses
  included. Columns beyond the cap wait a revolution for the same position.
* A two-colour ribbon prints red while ``color_o`` is high; the block sets it for the whole
  line, before the line's first strike.
* After the line's last strike the paper feed solenoid pulses for FEED_TIME clocks. The
  drum keeps turning, so the next line waits for the next reset pulse.
* A drum that stops (jammed paper, motor fault) sends no timing pulses: after STALL_TIME
  clocks without one the block turns everything off.
* The timing marks are evenly spaced, so at speed every interval between two timing pulses
  is the nominal one within the drum's tolerance. An extra, early or missing pulse is a
  SYNC fault as soon as the timing shows it (an extra pulse at the latest at the next real
  one): a pulse numbered past POSITIONS - 1, an interval shorter than MIN_INTERVAL, or
  MAX_INTERVAL clocks without a pulse. A printing line is then cut off within two clocks
  and struck again whole from the first reset pulse that closes a counted, fully checked
  revolution; the cut attempt never reports LINE_DONE.
* A line ends (LINE_DONE, feed) only when no check can any longer show a pulse it was
  struck from to be extra or wrongly numbered, printing starts only from a reset pulse
  whose revolution was counted whole with every interval checked, and the block runs only
  with interval checks that find every missing and extra pulse (START is refused
  otherwise), so no attempt struck from a wrongly numbered or extra pulse reports
  LINE_DONE. That holds for one fault in an interval. Two in one interval can cancel: an
  extra pulse where a mark is missing, or, with MAX_INTERVAL near 2 * MIN_INTERVAL, a
  missing mark followed by one early by more than the drum's tolerance, give intervals
  that pass both checks; the pair of the worked example below still finds the second. A
  reset sensor that has moved for good (one position early on every revolution) is found
  once, as COUNT, and then numbers every revolution alike, wrongly: no count can tell it
  from a correct one.
* The cut attempt's strikes stay on the paper under the re-strike: an extra pulse that
  passes its own check, or a late one that passes the LONG check, fires its hammer before
  the next pulse can show it, so a character of the cut attempt may be struck off its
  place (by up to MAX_INTERVAL - MIN_INTERVAL clocks of drum travel). The LINE_DONE that
  follows says the re-strike is whole and right, not that the paper line is clean: a host
  that must not deliver such a line treats a SYNC between its QUEUE and its LINE_DONE as a
  spoilt line.

One revolution
--------------

Not to scale: POSITIONS = 8, COLUMNS = 4, line *n* red with column 0 and column 3 at
position 2, column 1 at position 5, column 2 "no print"; MAX_SIMUL >= 2; line *n+1*
queued in black.

::

                revolution r: line n                                      revolution r+1: line n+1
   rp_i      _/‾‾\_________________________________________________________/‾‾\_______________
   tp_i      ____/‾\___/‾\___/‾\___/‾\___/‾\___/‾\___/‾\___/‾\_____________/‾\___/‾\___/‾\__
   position      0     1     2     3     4     5     6     7     (gap)     0     1     2
   hammer_o[0] ___________________/‾‾‾‾\_______________________________________________________
   hammer_o[3] ___________________/‾‾‾‾\_______________________________________________________
   hammer_o[1] _____________________________________/‾‾‾‾\_____________________________________
   hammer_o[2] ________________________________________________________________________________
   color_o   ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\___________________________________
   feed_o    ______________________________________________/‾‾‾‾‾‾‾\___________________________
   motor_o   ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   state     ARMED|PRINT ..................................| FEED  |RDY|ARMED|PRINT ..........
   bank A    PRINTING .....................................| FREE (host reloads it) ...........
   bank B    QUEUED ...................................................|PRINTING ............

The line ends once its last hammer is back at 0 and MIN_INTERVAL clocks have passed since
the last timing pulse before that (X = max(X0, E + MIN_INTERVAL), *Line sequencer*): the
bank is released, LINE_DONE sets and the feed pulses. The next line is armed (colour set,
bank printing) when the feed ends and starts at the next reset pulse. A drum with fewer
characters than timing pulses, or a blank sector for the feed, is programmed as the full
pulse count with "no print" on the unused positions.

Block diagram
-------------

::

   Wishbone ─► pcom_wb_front ─reg_if─► pdrum_regs ─► irq_o
                                        │  cfg_if: settings and RUNNING to every unit;
                                bank_if │  status and causes back from every unit
                                        ▼
                                   pdrum_lbuf ◄─── line_if: arm, release, flush ───┐
                                   2 banks                                         │
                                        │ line_if: entries                         │
                                        ▼                                          │
   tp_i ─► pdrum_sensor ─tp_if─┐   pdrum_sched ◄── seq_if: line_start, ──────── pdrum_seq ─► motor_o
   rp_i ─► pdrum_sensor ─rp_if─┤   pick, cap,      line_abort; idle back        ▲  ▲  │ ─► color_o
           sync2, glitch filter│   COLUMNS x                                    │  │  │ ─► feed_o
                               │   pulse timers ─► hammer_o                     │  │  │
                               ▼        ▲                                       │  │  │
                          pdrum_track ──┘ track_if: tp_event, tp_pos            │  │  │
                          position, ───── track_if: rev_start, sync_err, ───────┘  │  │
                          revolution,     short_window                             │  │
                          count,    ───── track_if: stall ─────────────────────────┘  │
                          intervals,◄──── track_if: motor_on, at_speed ───────────────┘
                          stall

Parameters
----------

======== ======= =========== ==========================================
name     default legal range meaning
======== ======= =========== ==========================================
COLUMNS  16      1 .. 24     print columns, one hammer each
======== ======= =========== ==========================================

Elaboration fails (``$fatal``) outside the range. The drum's positions per revolution are
a register (POSITIONS, 1 .. 16), not a parameter.

Top-level ports
---------------

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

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
   * - tp_i
     - in
     - timing sensor, high during a pulse, asynchronous
   * - rp_i
     - in
     - reset sensor, high during a pulse, asynchronous
   * - hammer_o[COLUMNS-1:0]
     - out
     - hammer solenoid of column k on bit k, active high
   * - color_o
     - out
     - ribbon colour shift, high: red
   * - feed_o
     - out
     - paper feed solenoid, active high
   * - motor_o
     - out
     - drum motor on, active high
   * - irq_o
     - out
     - level: a cause is set and enabled

Every output is driven from a flop.

Units and interfaces
--------------------

.. list-table::
   :header-rows: 1
   :widths: 18 28 54

   * - unit
     - file
     - role and ports besides ``clk_i``, ``rst_i``
   * - pundit_drum
     - rtl/drum/pundit_drum.sv
     - top: parameter COLUMNS, flat ports, the range check, instances and interfaces
   * - pcom_wb_front
     - rtl/common/pcom_wb_front.sv
     - the family's Wishbone front end: the ``wb_*`` ports, ``pcom_reg_if.front``
   * - pdrum_regs
     - rtl/drum/pdrum_regs.sv
     - parameter COLUMNS; address decode, refusal rules, settings, RUNNING, causes,
       ``irq_o``; ``pcom_reg_if.regs``, ``pdrum_cfg_if.regs``, ``pdrum_bank_if.regs``,
       ``pdrum_sensor_if.regs`` (two), ``pdrum_track_if.regs``, ``pdrum_seq_if.regs``
   * - pdrum_lbuf
     - rtl/drum/pdrum_lbuf.sv
     - parameter COLUMNS; the line-buffer wrapper: two banks of COLUMNS entries and two
       ATTR bits in flops (at most 242 bits), bank roles, NEXT, the printing bank;
       ``pdrum_bank_if.lbuf``, ``pdrum_line_if.lbuf``, ``pdrum_cfg_if.lbuf``
   * - pdrum_sensor
     - rtl/drum/pdrum_sensor.sv
     - one per sensor (instances for ``tp_i`` and ``rp_i``): ``pcalc_sync2`` then
       ``pcom_glitch_filter``; ``sensor_i``, ``pdrum_sensor_if.sensor``
   * - pcalc_sync2
     - rtl/pcalc_sync2.sv
     - the family's two-flop synchronizer, WIDTH 1, RESET_VALUE 0
   * - pcom_glitch_filter
     - rtl/common/pcom_glitch_filter.sv
     - shared cell, flat ports (below)
   * - pdrum_track
     - rtl/drum/pdrum_track.sv
     - position tracker, pulse count and interval checks, stall timer;
       ``pdrum_sensor_if.track`` (two), ``pdrum_cfg_if.track``, ``pdrum_track_if.track``
   * - pdrum_sched
     - rtl/drum/pdrum_sched.sv
     - parameter COLUMNS; pick stage, columns still to print, the MAX_SIMUL cap, COLUMNS
       pulse timers, ``hammer_o``; ``pdrum_track_if.sched``, ``pdrum_seq_if.sched``,
       ``pdrum_line_if.sched``, ``pdrum_cfg_if.sched``
   * - pdrum_pulse_timer
     - rtl/drum/pdrum_pulse_timer.sv
     - one column's delay and on-time counter and its ``hammer_o`` flop, flat ports
       (below); COLUMNS instances inside ``pdrum_sched``
   * - pdrum_seq
     - rtl/drum/pdrum_seq.sv
     - line sequencer, its time counter, line revolutions, ``motor_o``, ``color_o``,
       ``feed_o``; ``pdrum_seq_if.seq``, ``pdrum_track_if.seq``, ``pdrum_line_if.seq``,
       ``pdrum_cfg_if.seq``

Every interface also has a ``monitor`` modport (all inputs) for the bound checkers.
``pcom_reg_if`` is described in the family chapter. "Strobe" below means high for one
clock and acting at the edge that ends that clock.

.. list-table:: pdrum_sensor_if (modports sensor, regs, track, monitor), one per sensor
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - width[15:0]
     - regs
     - FILTER.TP_WIDTH or FILTER.RP_WIDTH
   * - level
     - sensor
     - filtered level (STATUS.TP_LEVEL, STATUS.RP_LEVEL), a flop
   * - rise
     - sensor
     - a flop, high in the first clock in which ``level`` is 1: the filtered edge

.. list-table:: pdrum_cfg_if (modports regs, track, sched, seq, lbuf, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - run
     - regs
     - STATUS.RUNNING
   * - positions[4:0], max_simul[4:0]
     - regs
     - POSITIONS, MAX_SIMUL
   * - delay[19:0], on_time[19:0]
     - regs
     - DELAY, ON_TIME
   * - feed_time[27:0], spinup_time[27:0], stall_time[27:0]
     - regs
     - FEED_TIME, SPINUP_TIME, STALL_TIME
   * - min_interval[27:0], max_interval[27:0]
     - regs
     - MIN_INTERVAL, MAX_INTERVAL
   * - idle_time[31:0]
     - regs
     - IDLE_TIME

.. list-table:: pdrum_track_if (modports track, seq, sched, regs, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - motor_on
     - seq
     - ``motor_o`` in this clock; the tracker clears itself while it is 0
   * - at_speed
     - seq
     - the state is READY, ARMED, PRINT or FEED in this clock (SPINUP_TIME has passed); the
       interval checks run only while it is 1
   * - tp_event
     - track
     - flop: a synchronized timing pulse was seen in the clock before
   * - tp_pos[3:0]
     - track
     - flop: that pulse's position; holds between events
   * - rev_start
     - track
     - flop: a reset pulse closed a counted, interval-checked revolution (synchronized,
       count = POSITIONS, begun at a reset pulse at speed with a timing pulse seen) and
       began the next in the clock before
   * - short_window
     - track
     - flop: a timing pulse in this clock would end a short interval (no ``tp`` for the
       last MIN_INTERVAL - 1 clocks is not yet true); the line waits for it to fall
   * - sync_err
     - track
     - flop: a SYNC fault was found in the clock before
   * - sync_kind[2:0]
     - track
     - flop: ``sync_fault_e`` of that fault while ``sync_err`` is 1, 0 (NONE) otherwise
   * - stall
     - track
     - combinational: STALL_TIME clocks without a timing pulse end with this clock
   * - synced
     - track
     - STATUS.SYNCED
   * - tp_count[4:0]
     - track
     - STATUS.TP_COUNT

.. list-table:: pdrum_seq_if (modports seq, sched, regs, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - state[2:0]
     - seq
     - ``seq_state_e``, STATUS.STATE
   * - printing
     - seq
     - state is PRINT
   * - line_start
     - seq
     - strobe: the armed line starts (the scheduler loads the columns to print)
   * - line_abort
     - seq
     - strobe: every timer and every column to print is cleared (a stop or a SYNC fault in
       PRINT)
   * - line_done
     - seq
     - strobe: the line is complete (LINE_DONE cause)
   * - line_revs[4:0]
     - seq
     - STATUS.LINE_REVS
   * - idle
     - sched
     - combinational: no column left to print and every pulse timer idle

.. list-table:: pdrum_bank_if (modports regs, lbuf, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - bank, idx[4:0]
     - regs
     - bank and column of the access, or bank of the QUEUE
   * - entry_we, wentry
     - regs
     - strobe: write ``wentry`` (``entry_t``) into column ``idx`` of ``bank``
   * - attr_we, wred
     - regs
     - strobe: write ``wred`` into ATTR[``bank``].RED
   * - queue_we
     - regs
     - strobe: ``bank`` becomes QUEUED
   * - rentry
     - lbuf
     - ``entry_t`` at ``bank``, ``idx``, combinational
   * - red[1:0]
     - lbuf
     - ATTR[b].RED of each bank
   * - state[1:0]
     - lbuf
     - ``bank_state_e`` of each bank, STATUS.BANK0, STATUS.BANK1
   * - next_bank
     - lbuf
     - STATUS.NEXT
   * - bad[1:0]
     - lbuf
     - bank b holds an entry k < COLUMNS with PRINT = 1 and POS >= POSITIONS,
       combinational

.. list-table:: pdrum_line_if #(COLUMNS) (modports lbuf, seq, sched, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - arm
     - seq
     - strobe: bank NEXT becomes PRINTING and the printing bank
   * - release_line
     - seq
     - strobe: the printing bank becomes FREE
   * - flush
     - seq
     - strobe: every bank becomes FREE
   * - pending
     - lbuf
     - a bank is QUEUED
   * - next_red, print_red
     - lbuf
     - ATTR.RED of bank NEXT and of the printing bank
   * - entries[COLUMNS-1:0]
     - lbuf
     - ``entry_t`` each: every entry of the printing bank (the bank last armed)

Shared cells
------------

``pcom_glitch_filter`` (``rtl/common/``, for any block that filters a synchronized
input) has a parameter WIDTH_W (default 16) and these ports:

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - port
     - dir
     - meaning
   * - clk_i, rst_i
     - in
     - clock, synchronous reset
   * - d_i
     - in
     - the input, already synchronized
   * - width_i[WIDTH_W-1:0]
     - in
     - N: clocks a new level must hold; 0 acts as 1
   * - level_o
     - out
     - filtered level, a flop, 0 after reset
   * - rise_o
     - out
     - a flop, high in the first clock in which ``level_o`` is 1

``pdrum_pulse_timer`` has ports ``clk_i``, ``rst_i``, ``start_i`` (strobe),
``clear_i`` (strobe, wins over ``start_i``), ``delay_i[19:0]``, ``on_time_i[19:0]``,
``busy_o`` and ``hammer_o`` (a flop); its timing is in *Firing* below.

Sensor front end
----------------

Each sensor input passes ``pcalc_sync2`` and then the glitch filter, like the keypad's
debounce in pundit_calc but counted in clocks: a new level must hold for N consecutive
clocks (N = FILTER.TP_WIDTH or FILTER.RP_WIDTH, 1 .. 65,535) before the filtered level
takes it. A pulse or a gap shorter than N yields no edge.

* Synchronizer: a level that ``tp_i`` has at edge c shows at the synchronizer's output in
  clock c+1 (clock c lasts from edge c to edge c+1).
* Filter: at each edge the count goes to 0 if the synchronized input equalled the
  filtered level in the clock before; otherwise, if the count was N-1, the filtered level
  takes the input's level and the count goes to 0; otherwise the count rises by one.
* The filtered edge is the clock in which ``rise`` is high, the first clock with the
  filtered level 1. Only rising edges are used downstream.

So a pulse that ``tp_i`` shows at N consecutive edges, c .. c+N-1, gives a filtered edge
in clock E = c + N + 1; one shown at N-1 edges gives none. A gap in a pulse is filtered
the same way.

::

   edge / clock    c-1   c     c+1   c+2  ...  c+N-1  c+N   c+N+1  c+N+2
   tp_i at edge     0    1     1     1          1      x     x      x
   synchronized     0    0     1     1          1      1     x      x
   count            0    0     0     1         N-2    N-1    0      .
   level            0    0     0     0          0      0     1      1
   rise             0    0     0     0          0      0     1      0

The filters run at all times from reset; the tracker ignores their edges while the motor
is off.

Position tracker
----------------

The tracker runs while ``motor_o`` is 1 and is cleared (not synchronized, count 0, gap
counter 0, no timing pulse seen) at every edge that ends a clock with ``motor_o`` 0. It
works on the filtered edges; ``tp`` and ``rp`` below mean a filtered edge (``rise``) of the
timing or reset sensor in the clock considered. Its count is the number of timing pulses
since the last reset pulse; its gap counter, shared by the interval checks and the stall
timer, is the number of clocks since the last ``tp`` (since motor start before the first).

.. list-table:: at the edge that ends each clock, the first matching row
   :header-rows: 1
   :widths: 34 66

   * - in a clock with
     - the tracker, at the edge that ends it
   * - a SYNC fault (table below)
     - ``sync_err``, ``sync_kind``; not synchronized, count 0; the clock's ``tp`` and
       ``rp`` are ignored (no ``tp_event``, no ``rev_start``)
   * - ``rp``, otherwise
     - synchronized; ``rev_start`` only if it was synchronized already and the revolution
       began at speed (the pulse closes a counted, interval-checked revolution); the
       revolution it begins is interval-checked if ``at_speed`` and a timing pulse was seen
       before this clock; with a ``tp`` in the same clock: ``tp_event`` with position 0 and
       count 1, else count 0
   * - ``tp`` alone, otherwise
     - count + 1; if synchronized, ``tp_event`` with position = count (before the add)

In every clock the gap counter goes to 0 after a ``tp`` (one in a fault clock included) and
rises by one otherwise, and a ``tp`` marks a timing pulse as seen.

SYNC faults
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 34 32 24

   * - kind
     - found in a clock with
     - what it catches
     - checked
   * - 1 COUNT
     - ``rp``, synchronized, count != POSITIONS
     - a revolution short of pulses (one missed, or a reset pulse early)
     - always
   * - 2 EXTRA
     - ``tp`` without ``rp``, count = POSITIONS: a pulse numbered past POSITIONS - 1
     - an extra pulse, or a missed reset pulse, at the end of a revolution
     - always, synchronized or not
   * - 3 SHORT
     - ``tp``, interval below MIN_INTERVAL
     - an extra or early pulse, where it happens
     - while checking
   * - 4 LONG
     - no ``tp``, MAX_INTERVAL clocks since the last ``tp``, ``stall`` low
     - a missing or late pulse, where it happens
     - while checking

The kind is what ``sync_kind`` carries and STATUS.SYNC_FAULT shows (``sync_fault_e``; 0 is
NONE); when several match in one clock, the lowest number is reported. "Checking" means
synchronized, ``at_speed`` (the sequencer is past SPINUP, so a drum still gathering speed
raises nothing) and a timing pulse seen since the motor started.

Intervals are measured on the filtered edges, after the synchronizer and the glitch
filter, in clocks: with consecutive ``tp`` in clocks E1 and E2 the interval is E2 - E1.
The filter delays both edges alike, so the interval is that of the sensor's rising edges
to within their jitter. A legal interval is MIN_INTERVAL .. MAX_INTERVAL:

* SHORT is found in clock E2 when E2 - E1 < MIN_INTERVAL.
* LONG is found in clock E1 + MAX_INTERVAL when no ``tp`` came in clocks E1+1 ..
  E1+MAX_INTERVAL (the MAX_INTERVAL-th clock without a timing pulse, counted as the stall
  counts its clocks). When checking starts with the gap already that long, LONG is found
  in the first checking clock.
* The interval across the reset pulse (position POSITIONS-1 to position 0) is checked like
  every other: the marks are evenly spaced (*The mechanism*).

A fault takes the tracker out of synchronization, so it checks no interval until the next
reset pulse synchronizes it again; the count checks COUNT and EXTRA go on. The reset pulse
that synchronizes gives no ``rev_start``, at motor start as after a fault: nothing yet shows
that it is the real one (a spurious reset pulse numbers every later timing pulse wrong with
every interval legal), so a line starts only at the next reset pulse, which closes a
revolution of exactly POSITIONS pulses counted from it (or finds COUNT or EXTRA), and only
if every interval of that revolution was checked: it must have begun at speed, with a
timing pulse seen since the motor started. In SPINUP no interval is checked, and there an
extra pulse and a reset pulse one position early would give the right count with every
pulse numbered wrong; a revolution begun in SPINUP therefore starts no line, and the reset
pulse that closes it begins one that may. One fault is reported per loss of synchronization,
plus EXTRA once every POSITIONS + 1 pulses while no reset pulse comes (a dead reset sensor).

So position 0 is the first timing pulse whose filtered edge is in the same clock as the
reset pulse's or later. Before the first reset pulse after the motor starts, and after a
SYNC fault until the next reset pulse, the tracker is not synchronized: timing pulses are
counted but none fires a hammer. The reset pulse that finds a short count does not
resynchronize; the one after it does. No line prints in the revolution that a
synchronizing reset pulse opens.

Choosing MIN_INTERVAL and MAX_INTERVAL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the drum's nominal interval I0 in clocks (the clock frequency divided by revolutions
per second times POSITIONS), its speed tolerance t (a fraction) and the edge jitter J in
clocks (mark placement plus the longest sensor chatter, which moves a filtered edge by up
to its length):

::

   MIN_INTERVAL = floor(I0 * (1 - t)) - J       every real interval passes both checks
   MAX_INTERVAL = ceil(I0 * (1 + t)) + J
   required:  MAX_INTERVAL < 2 * MIN_INTERVAL   (t up to about a third)
              MAX_INTERVAL < STALL_TIME         (else the stall comes first, see below)
              SPINUP_TIME long enough for the drum to be within t at READY

Why the first requirement: a missing pulse makes an interval of at least 2 * MIN_INTERVAL,
so LONG comes before the next real pulse and no pulse is ever numbered wrong; an extra pulse
splits a real interval (at most MAX_INTERVAL) in two, one part below MIN_INTERVAL. An extra
pulse in the first part of an interval is caught itself. One in the second part, at least
MIN_INTERVAL after the last pulse, passes its own check and is numbered as the next
position: it is caught at the real pulse that follows, less than MIN_INTERVAL later, and
any hammer it started is cut off there; one whose DELAY ended before that has struck part
of the wrong character. No check can tell an extra pulse sooner than the next one shows,
so a line does not end until MIN_INTERVAL clocks have passed since its last timing pulse
(``short_window`` low, *Line sequencer*): a line struck from an extra pulse is cut off at
the real one and struck again, never reported done.
An extra pulse within the filter width of a real one merges with it and is harmless.

Worked example at 400 MHz: a 16-position drum at 25 revolutions per second (1,500 rpm),
speed within 10%, J = 4,000 clocks (10 us).

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - figure
     - value
     - register word
   * - I0
     - 400,000,000 / (25 * 16) = 1,000,000 clocks (2.5 ms)
     -
   * - MIN_INTERVAL
     - 900,000 - 4,000 = 896,000 (2.24 ms)
     - 0x000D_AC00
   * - MAX_INTERVAL
     - 1,100,000 + 4,000 = 1,104,000 (2.76 ms)
     - 0x0010_D880
   * - check
     - 1,104,000 < 2 * 896,000 = 1,792,000, and below STALL_TIME's 80,000,000
     -
   * - a missing pulse
     - LONG 1,104,000 clocks after the last pulse, every hammer off 2 clocks later; if the
       drum has stopped, the stall 78,896,000 clocks after LONG
     -

The first requirement is enforced: START is refused (ERR) while MAX_INTERVAL >= 2 *
MIN_INTERVAL, so the block never runs, and never prints, with interval checks that could
miss a pulse. The reset values (MIN_INTERVAL 1, MAX_INTERVAL 268,435,455) turn both
interval checks off and do not meet it: with them only the count at the reset pulse would
check the numbering, after the line had ended, and a missing and an extra pulse in one
revolution cancel in the count. No default fits every drum, and one that fits a single
speed would fault every pulse of a drum of another, so the host writes both from its
drum's figures before the first START. MAX_INTERVAL at or above STALL_TIME is allowed: a
missing pulse then stops the drum by the stall (the line abandoned, never done) before a
wrongly numbered pulse can come.

Stall
~~~~~

The tracker's gap counter also times the stall. With S = STALL_TIME, if the motor is on
from clock M and no timing pulse arrives, ``stall`` is high in clock M+S-1; after a ``tp``
in clock T, in clock T+S. The sequencer stops at the edge that ends that clock. The stall
timer also runs during spin-up: STALL_TIME must exceed the time from motor start to the
first timing pulse.

The gap check and the stall on one drum that stops after a ``tp`` in clock T, G being
MAX_INTERVAL; each keeps its own cause and response:

================ =================================================================
G against S      what happens
================ =================================================================
G < S            LONG found in clock T+G (if checking): SYNC, the line cut and
                 re-armed; then ``stall`` in clock T+S: STALL, STOPPED, both banks
                 FREE. Both causes set, S - G clocks apart
G = S            one clock, T+S: the stall wins, STALL alone (LONG needs ``stall``
                 low; the stop clears the tracker)
G > S            the stall comes first and clears the tracker: STALL alone; the gap
                 check never fires
================ =================================================================

Line buffer
-----------

Two banks, 0 and 1, of COLUMNS entries and one ATTR word each. A bank is FREE, QUEUED or
PRINTING (STATUS.BANK0, STATUS.BANK1); after reset both are FREE with every entry "no
print" and RED 0.

============ ======== ================== ==========================================
bits         field    value              meaning
============ ======== ================== ==========================================
3:0          POS      0 .. POSITIONS-1   drum position of the column's character
4            PRINT    1                  print the character at POS
4            PRINT    0                  no print (POS kept, unused)
31:5         \-       0                  read 0, dropped on write
============ ======== ================== ==========================================

* The host writes entries and ATTR of a FREE bank only; a write to a QUEUED or PRINTING
  bank is refused (ERR). Reads of either bank are always answered.
* COMMAND.QUEUE with COMMAND.BANK = b makes bank b QUEUED at its accepting edge. It is
  refused if bank b is not FREE, if it holds an entry k < COLUMNS with PRINT = 1 and
  POS >= POSITIONS, or in a clock in which the sequencer stops at the edge that ends it
  (``stall`` high, or RUNNING 0 in a state other than STOPPED): the flush at that edge
  would drop the line the ACK had accepted.
* Lines print in the order queued. NEXT (STATUS.NEXT) names the bank armed next: after
  every edge that leaves exactly one bank QUEUED, NEXT is that bank; otherwise it holds
  (reset 0). Both banks are QUEUED only while no line is armed or printing.
* The sequencer arms bank NEXT (QUEUED to PRINTING) when it takes the line, releases it
  (to FREE) at the edge at which the line ends with LINE_DONE, and flushes both banks to
  FREE when it stops. A line cut off by a SYNC fault keeps its bank PRINTING and is struck
  again whole (*Line sequencer*), so a queued line leaves the buffer only by LINE_DONE or
  by a flush (STOP, stall, reset): never lost otherwise, never completed twice.
* A line with no PRINT entry is legal: it prints nothing and feeds the paper.

QUEUE and STOP: a user expects STOP to drop every line queued before it and to keep every
line queued after it for the next START. With the STOP accepted at edge A (its ACK in clock
A, RUNNING 0 from clock A) and the flush at edge A+1:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - QUEUE accepted at
     - outcome
   * - A-2 or before
     - ACK; the bank is QUEUED (or armed by then) and FREE again at A+1
   * - A+1
     - cannot happen: clock A carries the STOP's ACK, so the front end takes no request in
       it; the rule above would refuse one (ERR)
   * - A+2 or later
     - ACK; the state is STOPPED, the bank stays QUEUED and prints after the next START
       (IDLE, SPINUP, READY, ARMED, ...)

A STOP while RUNNING is already 0 does nothing, so it flushes nothing. A stall makes the
same edge: with ``stall`` high in clock K, a QUEUE accepted at K+1 is refused (ERR), one
accepted at K+2 or later is kept for the next START, one accepted at K or before is
flushed at K+1.

Firing
------

At each synchronized timing pulse of position p while a line prints, the scheduler
picks, among the columns still to print whose entry has POS = p, the lowest-numbered
ones, at most MAX_SIMUL minus the number of pulse timers busy in the pick clock, and
starts their pulse timers. The rest stay to print and
wait for p on a later revolution. A column is picked once per line; a line starts with
every column whose PRINT is 1 still to print. Picks happen only in PRINT, from the
revolution that the line's start opens.

The pipeline from a timing pulse whose filtered edge is in clock E (D = DELAY, 3 ..
1,048,575; T = ON_TIME, 1 .. 1,048,575):

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - clock
     - event
   * - E
     - filtered edge (``tp_if.rise``)
   * - E+1
     - tracker: ``tp_event``, ``tp_pos`` = p; a line armed and a reset pulse in clock E
       that closes a counted revolution give ``rev_start`` and ``line_start`` here
   * - E+2
     - scheduler: pick from the columns still to print (those of a line started at E+1
       included) and the printing bank's entries
   * - E+3
     - the picked columns' timers run; they leave the columns still to print
   * - E+D .. E+D+T-1
     - ``hammer_o[k]`` is 1 for each picked column k: exactly T clocks
   * - E+D+T
     - the hammers are 0 again and those timers idle

Each timer runs on its own, so hammers picked at later pulses may overlap earlier ones,
but the pick counts the timers still busy, so at no clock are more than MAX_SIMUL timers
busy or hammers on. When D + T is longer than the timing pulse period, columns of the
next position may therefore wait a revolution. With
``tp_i`` first seen high at edge c, a hammer goes on in clock c + N + 1 + D.

When every timer is idle again before the next timing pulse (D + T shorter than its
period), a line strikes in max over p of ceil(n_p / MAX_SIMUL) revolutions, n_p being the
number of its columns at position p. STATUS.LINE_REVS counts the revolutions a line spans: 1 at
its start, plus 1 at each ``rev_start`` while it prints (one more than the striking
revolutions when the last hammer is still busy, or the line still waits for
``short_window`` to fall, at the next reset pulse), saturating at 31; it holds until the
next line starts.

Line sequencer
--------------

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - state
     - outputs
     - left when
   * - STOPPED
     - all off
     - RUNNING is 1: IDLE
   * - IDLE
     - all off
     - a bank is QUEUED: SPINUP
   * - SPINUP
     - motor
     - after SPINUP_TIME clocks: READY
   * - READY
     - motor
     - a bank is QUEUED: ARMED (arm bank NEXT); else after IDLE_TIME clocks: IDLE
   * - ARMED
     - motor, colour
     - ``rev_start``: PRINT (``line_start``, LINE_REVS 1)
   * - PRINT
     - motor, colour, hammers
     - ``sync_err``: ARMED (line cut off, bank kept, struck again from the next
       ``rev_start``); else scheduler idle and ``short_window`` low: FEED (release,
       LINE_DONE)
   * - FEED
     - motor, feed
     - after FEED_TIME clocks: READY

In every state but STOPPED, RUNNING 0 or ``stall`` takes it to STOPPED at the next edge,
before any other rule: both banks are flushed and a printing line is abandoned.
``motor_o`` is 1 in SPINUP, READY, ARMED, PRINT and FEED; ``feed_o`` in FEED; ``color_o``
in ARMED and PRINT when the printing bank's RED is 1. "After X clocks" means the state
lasts exactly X clocks from the edge that enters it.

* Colour: set at the arm edge, so the ribbon shifts while the sequencer waits for the
  reset pulse, before the line's first strike; cleared at the edge the line ends.
* Motor: on from the edge after a line is queued in IDLE; off after IDLE_TIME clocks in
  READY with nothing queued, on STOP and on a stall.

The end of a line and the start of the next. X0 is the clock in which the line's last
hammer is 0 again (clock E+D+T of its last pick; for a line with nothing to print, its
first PRINT clock) and E the clock of the last filtered timing edge before X0; the line
ends in clock X = max(X0, E + MIN_INTERVAL), the first clock from X0 on in which
``short_window`` is low. Until then a timing pulse would be SHORT and would show the last
one extra, cutting the line off instead (no pulse can come between X0 and X without a
fault):

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - clock
     - event
   * - X
     - PRINT, scheduler idle, ``short_window`` low, no ``sync_err``: ``line_done``,
       ``release_line``
   * - X+1 .. X+FEED_TIME
     - FEED: ``feed_o`` 1, ``color_o`` 0; the bank FREE and LINE_DONE set from X+1
   * - X+FEED_TIME+1
     - READY
   * - X+FEED_TIME+2
     - ARMED, if a bank is QUEUED: ``color_o`` per its RED, bank PRINTING
   * - R, R >= X+FEED_TIME+1
     - filtered edge of the first reset pulse in or after clock X+FEED_TIME+1
   * - R+1, R+2
     - ``rev_start`` and ``line_start``; PRINT from R+2

Throughput: with MAX_SIMUL not reached, all strikes of a line fall in its first
revolution, and the next queued line prints in the next revolution whenever the reset
pulse's filtered edge comes at or after clock X + FEED_TIME + 1. A feed that ends later
costs exactly that one revolution; nothing else loses one. X is at least MIN_INTERVAL
after the timing pulse of the line's last struck position, so a line that strikes at a
position whose pulse comes less than MIN_INTERVAL + FEED_TIME + 1 clocks before the reset
pulse feeds after it and the next line waits a revolution.

A SYNC fault while printing
~~~~~~~~~~~~~~~~~~~~~~~~~~~

F is the clock in which the tracker finds the fault: the filtered edge of the pulse for
COUNT, EXTRA and SHORT, clock E1 + MAX_INTERVAL for LONG (*SYNC faults*).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - clock
     - event
   * - F
     - fault found; the clock's pulses are ignored, so no ``tp_event`` and no pick follow
       from them
   * - F+1
     - ``sync_err``, ``sync_kind``; in PRINT ``line_abort``: no timer starts in this clock,
       and the line does not end (no ``line_done``) even if the scheduler is idle
   * - F+2
     - every pulse timer idle, every ``hammer_o`` 0, no column to print; state ARMED, the
       bank still PRINTING with its contents, ``color_o`` still per its RED, LINE_REVS held;
       IRQ_CAUSE.SYNC and STATUS.SYNC_FAULT set; the tracker not synchronized from F+1
       until R+1 (so synchronized again at F+2 when R = F+1)
   * - F+3
     - ``irq_o`` 1 if SYNC is enabled
   * - R, R >= F+1
     - filtered edge of the first reset pulse after clock F (one in F itself is ignored):
       the tracker synchronizes, with no ``rev_start``
   * - R2, R2 > R
     - filtered edge of the next reset pulse: with POSITIONS timing pulses counted since R
       it closes a counted revolution (else COUNT or EXTRA, and the count starts again)
   * - R2+1, R2+2
     - ``rev_start`` and ``line_start`` (LINE_REVS 1); PRINT from R2+2, with every column
       whose PRINT is 1 to print again

* A hammer pulse in progress is cut off: one on in clock F+1, or turned on in F+1 by its
  DELAY, is 0 from F+2 after fewer than ON_TIME clocks; one still in its DELAY never goes
  on. These are the only hammer pulses shorter than ON_TIME apart from a stop and a reset.
* The line is struck again whole, over the same paper line (nothing is fed): a column
  struck before the fault strikes the same character at the same place again. The other
  bank keeps its role (QUEUED stays QUEUED, NEXT unchanged), so lines still print in the
  order queued and no other line is printed over the cut one.
* A drum that faults on every revolution re-strikes the line on every revolution, each
  time with SYNC; a host that gives up on the line sends STOP, which flushes both banks.
* A stop (STOP, stall) found in F+1 wins: STOPPED at F+2, both banks FREE.
* Outside PRINT a fault only sets SYNC and STATUS.SYNC_FAULT and takes the tracker out of
  synchronization: an ARMED line stays armed and starts at the reset pulse after the one
  that resynchronizes; a feed runs to its end.

Errors, STOP and reset
----------------------

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - event
     - found in clock
     - response
   * - stall
     - K: ``stall`` high
     - at edge K+1: STOPPED, RUNNING 0, drum outputs 0, both banks FREE, STALL cause;
       ``irq_o`` from K+2 if enabled
   * - SYNC
     - F: a fault of *SYNC faults* (the filtered edge in F, or F = E1 + MAX_INTERVAL);
       ``sync_err`` high in F+1
     - at edge F+2: SYNC cause, STATUS.SYNC_FAULT; in PRINT the line is cut off (hammers
       0 from F+2, no LINE_DONE) and re-armed; the tracker resynchronizes at the next
       reset pulse; ``irq_o`` from F+3 if enabled
   * - STOP
     - accepted at edge A (RUNNING 0)
     - at edge A+1: STOPPED, drum outputs 0, both banks FREE, no cause
   * - reset
     - ``rst_i`` high at an edge
     - at that edge: the reset state below; every output 0 from the next clock

The drum outputs are ``hammer_o``, ``color_o``, ``feed_o`` and ``motor_o``; with the ACK in
clock A, a STOP turns them off in the clock after it. No hammer is ever on longer than
ON_TIME (the settings cannot change while RUNNING), and none is on outside PRINT, so none
while the motor is off or the sequencer stopped.

Register map
------------

Byte addresses in the 4 KiB window; every register is one 32-bit word. Fields not listed
read 0 and are ignored on write. The settings (0x010 .. 0x030, 0x038 and 0x03C) are
written only while RUNNING is 0, so every line of a run prints with one set of timings;
all times are in clocks of 2.5 ns.

.. list-table::
   :header-rows: 1
   :widths: 10 12 8 12 9 49

   * - address
     - register
     - bits
     - field
     - access
     - meaning, reset value
   * - 0x000
     - STATUS
     - 0
     - RUNNING
     - R
     - set by START, cleared by STOP or a stall; 0
   * -
     -
     - 1
     - SYNCED
     - R
     - the tracker is synchronized; 0
   * -
     -
     - 2
     - TP_LEVEL
     - R
     - filtered timing-sensor level; 0
   * -
     -
     - 3
     - RP_LEVEL
     - R
     - filtered reset-sensor level; 0
   * -
     -
     - 6:4
     - STATE
     - R
     - sequencer state: 0 STOPPED, 1 IDLE, 2 SPINUP, 3 READY, 4 ARMED, 5 PRINT, 6 FEED; 0
   * -
     -
     - 7
     - NEXT
     - R
     - the bank armed next; 0
   * -
     -
     - 9:8
     - BANK0
     - R
     - bank 0: 0 FREE, 1 QUEUED, 2 PRINTING; 0
   * -
     -
     - 11:10
     - BANK1
     - R
     - bank 1, as BANK0; 0
   * -
     -
     - 14:12
     - SYNC_FAULT
     - R
     - kind of the last SYNC fault: 0 NONE, 1 COUNT, 2 EXTRA, 3 SHORT, 4 LONG; set at the
       edge SYNC sets, held until the next fault; 0
   * -
     -
     - 20:16
     - TP_COUNT
     - R
     - timing pulses since the last reset pulse (tracker count); 0
   * -
     -
     - 28:24
     - LINE_REVS
     - R
     - revolutions of the current or last line; 0
   * - 0x004
     - COMMAND
     - 0
     - START
     - W
     - 1: RUNNING 1 (nothing if already 1); refused while MAX_INTERVAL >= 2 *
       MIN_INTERVAL; reads return 0
   * -
     -
     - 1
     - STOP
     - W
     - 1: RUNNING 0, the sequencer stops at the next edge (nothing if already 0)
   * -
     -
     - 2
     - QUEUE
     - W
     - 1: bank BANK becomes QUEUED
   * -
     -
     - 8
     - BANK
     - W
     - the bank QUEUE names
   * - 0x008
     - IRQ_EN
     - 2:0
     - IRQ_EN
     - R/W
     - per-cause enable, bit 0 LINE_DONE, bit 1 STALL, bit 2 SYNC; 0
   * - 0x00C
     - IRQ_CAUSE
     - 0
     - LINE_DONE
     - R/W1C
     - set at the edge at which a line ends; 0
   * -
     -
     - 1
     - STALL
     - R/W1C
     - set at the edge that ends a clock with ``stall`` high; 0
   * -
     -
     - 2
     - SYNC
     - R/W1C
     - set at the edge that ends a clock with ``sync_err`` high; 0
   * - 0x010
     - POSITIONS
     - 4:0
     - POSITIONS
     - R/W
     - timing pulses per revolution, 1 .. 16; 16
   * - 0x014
     - MAX_SIMUL
     - 4:0
     - MAX_SIMUL
     - R/W
     - hammers one pulse starts at most, 1 .. 31 (COLUMNS or more: no cap); 4
   * - 0x018
     - FILTER
     - 15:0
     - TP_WIDTH
     - R/W
     - timing-sensor filter, 1 .. 65,535 clocks; 1,000
   * -
     -
     - 31:16
     - RP_WIDTH
     - R/W
     - reset-sensor filter, 1 .. 65,535 clocks; 1,000
   * - 0x01C
     - DELAY
     - 19:0
     - DELAY
     - R/W
     - filtered timing edge to hammer on, 3 .. 1,048,575; 40,000 (100 us)
   * - 0x020
     - ON_TIME
     - 19:0
     - ON_TIME
     - R/W
     - hammer on-time, 1 .. 1,048,575; 200,000 (0.5 ms)
   * - 0x024
     - FEED_TIME
     - 27:0
     - FEED_TIME
     - R/W
     - feed pulse, 1 .. 268,435,455; 8,000,000 (20 ms)
   * - 0x028
     - SPINUP_TIME
     - 27:0
     - SPINUP_TIME
     - R/W
     - motor start to READY, 1 .. 268,435,455; 40,000,000 (100 ms)
   * - 0x02C
     - STALL_TIME
     - 27:0
     - STALL_TIME
     - R/W
     - clocks without a timing pulse that make a stall, 1 .. 268,435,455; 80,000,000
       (200 ms)
   * - 0x030
     - IDLE_TIME
     - 31:0
     - IDLE_TIME
     - R/W
     - READY with nothing queued before the motor stops, 1 .. 4,294,967,295;
       400,000,000 (1 s)
   * - 0x034
     - PARAMS
     - 4:0
     - COLUMNS
     - R
     - the COLUMNS parameter
   * - 0x038
     - MIN_INTERVAL
     - 27:0
     - MIN_INTERVAL
     - R/W
     - shortest legal timing-pulse interval, 1 .. 268,435,455; 1 (START needs
       MAX_INTERVAL < 2 * MIN_INTERVAL)
   * - 0x03C
     - MAX_INTERVAL
     - 27:0
     - MAX_INTERVAL
     - R/W
     - longest legal timing-pulse interval, clocks without a timing pulse that make a LONG
       fault, 1 .. 268,435,455 (STALL_TIME or more: check off); 268,435,455
   * - 0x040 + 4b
     - ATTR[b]
     - 0
     - RED
     - R/W
     - line in bank b prints red, b = 0, 1; 0
   * - 0x100 + 4k
     - BANK0[k]
     - entry
     - \-
     - R/W
     - bank 0, column k, k < COLUMNS; 0 (no print)
   * - 0x180 + 4k
     - BANK1[k]
     - entry
     - \-
     - R/W
     - bank 1, column k, k < COLUMNS; 0 (no print)

Reset words: STATUS 0x0000_0000, IRQ_EN 0, IRQ_CAUSE 0, POSITIONS 0x0000_0010,
MAX_SIMUL 0x0000_0004, FILTER 0x03E8_03E8, DELAY 0x0000_9C40, ON_TIME 0x0003_0D40,
FEED_TIME 0x007A_1200, SPINUP_TIME 0x0262_5A00, STALL_TIME 0x04C4_B400, IDLE_TIME
0x17D7_8400, PARAMS 0x0000_0010 at COLUMNS = 16, MIN_INTERVAL 0x0000_0001, MAX_INTERVAL
0x0FFF_FFFF, ATTR 0, every bank entry 0. STATUS shows the state in the accepting clock.

Refused accesses
----------------

ERR, with no side effect at all, answers:

* any address not in the map: the gaps, ATTR beyond b = 1, BANK0[k] and BANK1[k] with
  k >= COLUMNS;
* any write whose ``wb_sel_i`` is not 1111 (reads ignore ``wb_sel_i``);
* a write to STATUS or PARAMS (read-only);
* a write to BANKb[k] or ATTR[b] while bank b is not FREE;
* a write to COMMAND with START and STOP both 1, or STOP and QUEUE both 1;
* a write to COMMAND with START = 1 while MAX_INTERVAL >= 2 * MIN_INTERVAL (the interval
  checks could miss a pulse: *Choosing MIN_INTERVAL and MAX_INTERVAL*), compared in the
  accepting clock;
* a write to COMMAND with QUEUE = 1 while bank BANK is not FREE, while it holds an entry
  k < COLUMNS with PRINT = 1 and POS >= POSITIONS, or in a clock in which the sequencer
  stops (``stall`` high, or RUNNING 0 in a state other than STOPPED: the flush at that
  edge would drop it);
* a write to a setting (0x010 .. 0x030, 0x038, 0x03C) while RUNNING is 1;
* a write to POSITIONS while either bank is not FREE;
* a write with a value out of range: POSITIONS 0 or above 16, MAX_SIMUL 0, TP_WIDTH or
  RP_WIDTH 0, DELAY below 3, ON_TIME, FEED_TIME, SPINUP_TIME, STALL_TIME, IDLE_TIME,
  MIN_INTERVAL or MAX_INTERVAL 0.

MIN_INTERVAL above MAX_INTERVAL is not refused (the two are written one at a time, in
either order); with it every checked interval faults, SHORT or LONG.

Every condition is taken in the accepting clock. Everything else is answered with ACK:
reads of every mapped register, COMMAND (reads 0) and both banks in any role included, and
writes of the writable fields. COMMAND with no bit set is acknowledged and does nothing.

Interrupts
----------

Three causes, LINE_DONE (bit 0), STALL (bit 1) and SYNC (bit 2), follow the family's
convention: sticky, set at the edge of their event, cleared by writing 1 to their
IRQ_CAUSE bit; a set at the same edge as a clear wins. ``irq_o`` loads at every edge the
OR over (IRQ_CAUSE AND IRQ_EN) as it was before that edge, so it rises one clock after a
cause sets (or its enable is written) and falls one clock after the clear.

SYNC stands for all four fault kinds, which have one response; STATUS.SYNC_FAULT says which
was last. A LONG fault and a later stall of the same dead drum set SYNC and STALL each at
its own edge.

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
     - ``hammer_o``, ``color_o``, ``feed_o``, ``motor_o``, ``irq_o``, ``wb_ack_o``,
       ``wb_err_o``, ``wb_dat_o`` all 0
   * - registers
     - reset values of the map; RUNNING 0, STATUS.SYNC_FAULT 0 (NONE)
   * - line buffer
     - both banks FREE, every entry 0 (no print), both RED 0, NEXT 0, printing bank 0
   * - sensors
     - synchronizer flops 0, filtered levels 0, counts 0, no edge
   * - tracker
     - not synchronized, count 0, gap counter 0, no timing pulse seen, no revolution
       checked, no event, ``tp_pos`` 0, ``sync_kind`` 0 (NONE), ``short_window`` 0
   * - scheduler
     - no pick, no column to print, every pulse timer idle
   * - sequencer
     - STOPPED, time counter 0, LINE_REVS 0

Cycle model
-----------

The reference model can follow these rules clock by clock. Values on the right are those
of the clock before the edge; everything updates at the edge together. P = POSITIONS,
S = STALL_TIME, D = DELAY, T = ON_TIME, IMIN = MIN_INTERVAL, IMAX = MAX_INTERVAL;
``motor`` is ``motor_o``.

::

   sensor x (x = tp, rp; N = its width, at least 1):
     meta <= x_i;  s <= meta
     if s == level:          cnt <= 0;            rise <= 0
     elif cnt + 1 >= N:      level <= s; cnt <= 0; rise <= s
     else:                   cnt <= cnt + 1;      rise <= 0

   tracker (tp = tp.rise, rp = rp.rise):
     stall    = motor & !tp & gap == S - 1
     at_speed = state in {READY, ARMED, PRINT, FEED}
     checking = synced & at_speed & seen
     kind     = first of:  rp & synced & count != P          COUNT (1)
                           tp & !rp & count == P             EXTRA (2)
                           checking & tp & gap + 1 < IMIN    SHORT (3)
                           checking & !tp & !stall
                                    & gap + 1 >= IMAX        LONG  (4)
                           otherwise                         NONE  (0)
     short_window = gap + 1 < IMIN     (gap as in this clock; 0 after a tp or motor off)
     tp_event <= 0; rev_start <= 0; sync_err <= 0; sync_kind <= NONE
     if !motor:          synced <= 0; count <= 0; gap <= 0; seen <= 0; checked <= 0
     else:
       gap <= tp ? 0 : gap + 1;  seen <= seen | tp
       if kind != NONE:  sync_err <= 1; sync_kind <= kind; synced <= 0; count <= 0
       elif rp:          rev_start <= synced & checked; synced <= 1; count <= tp
                         checked <= at_speed & seen
                         if tp: tp_event <= 1; tp_pos <= 0
       elif tp:          count <= count + 1
                         if synced: tp_event <= 1; tp_pos <= count

   sequencer (first matching rule):
     stop       = state != STOPPED & (!RUNNING | stall)
     idle       = todo == 0 & every timer idle
     line_abort = state == PRINT & (stop | sync_err)
     stop:                  state <= STOPPED; flush (both banks FREE)
     STOPPED & RUNNING:     state <= IDLE
     IDLE & pending:        state <= SPINUP; cnt <= 0
     SPINUP:                cnt == SPINUP_TIME-1 ? (state <= READY; cnt <= 0) : cnt++
     READY & pending:       state <= ARMED; arm (NEXT becomes PRINTING, printing bank)
     READY:                 cnt == IDLE_TIME-1 ? state <= IDLE : cnt++
     ARMED & rev_start:     state <= PRINT; line_start; revs <= 1
     PRINT & sync_err:      state <= ARMED     (bank stays PRINTING, revs held)
     PRINT & idle & !short_window:
                            state <= FEED; cnt <= 0; release; cause LINE_DONE
     PRINT & rev_start:     revs <= min(revs + 1, 31)
     FEED:                  cnt == FEED_TIME-1 ? (state <= READY; cnt <= 0) : cnt++

   scheduler:
     pick <= tp_event; pick_pos <= tp_pos
     match[k] = todo[k] & entries[k].POS == pick_pos
     sel      = pick & state == PRINT & !line_abort
                ? the lowest min(MAX_SIMUL - popcount(busy), popcount(match)) ones
                  of match : 0            (busy: every timer's busy_o in this clock)
     if line_abort:        todo <= 0; every timer idle
     elif line_start:      todo[k] <= entries[k].PRINT   (printing bank, k < COLUMNS)
     else:                 todo <= todo & ~sel; timer k starts for each k in sel

   timer k started at edge B (B = E+3):
     busy in clocks B .. B+D+T-4; hammer_o[k] = 1 in clocks B+D-3 .. B+D+T-4

   outputs in a clock, from the state in that clock:
     motor_o = state in {SPINUP, READY, ARMED, PRINT, FEED}
     feed_o  = state == FEED
     color_o = state in {ARMED, PRINT} & ATTR[printing bank].RED

   registers: RUNNING <= 1 on START (refused while IMAX >= 2 IMIN), 0 on STOP, 0 when
   stall; causes set on line_done
   (the PRINT & idle rule taken), stall and sync_err; SYNC_FAULT <= sync_kind when
   sync_err; QUEUE refused when stop (as well as the map's other rules); the line
   buffer's NEXT follows its rule after every edge.

Host accesses act at their accepting edge as the register map says.

Verification plan
-----------------

A C++ Verilator harness at the ``pundit_drum`` top with a Wishbone bus-functional model
like pundit_calc's, a drum plant model (motor on/off with spin-up and coast, POSITIONS
timing pulses and one reset pulse per revolution at a programmable speed, sensor bounce,
missing, extra, early and late pulses, a jam), a capture of every output per clock, and a
reference model written from this chapter; named seeds; random initial state; assertions
on; COLUMNS = 1, 16 and 24. The tests must check:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - group
     - checks
   * - registers
     - every reset word; write and read back of every writable field; unlisted bits read
       0; COMMAND reads 0; PARAMS; STATUS fields against the model in the accepting clock
   * - refused accesses
     - each kind in the list, at its boundary values (POSITIONS 16 and 17, DELAY 2 and
       3, MIN_INTERVAL and MAX_INTERVAL 0 and 1, POS = POSITIONS-1 and POSITIONS, START
       with MAX_INTERVAL = 2 * MIN_INTERVAL and one below, the reset values, and the top of
       the field where 2 * MIN_INTERVAL needs a 29th bit): ERR, ``wb_dat_o`` 0, and no
       change anywhere (registers, banks, roles, NEXT, causes, outputs)
   * - bus
     - one ACK or ERR per transfer, one wait state, back-to-back block cycles, no response
       without CYC and STB, the cycle-abort rule with CYC dropped in the response clock
   * - glitch filter
     - for N = 1, 2 and random: a pulse of N clocks gives a filtered edge in clock c+N+1,
       N-1 clocks gives none; a gap of N-1 inside a pulse gives one edge, a gap of N two;
       both sensors, through STATUS levels and through hammer timing
   * - tracker
     - position 0 with ``rp`` before and in the same clock as ``tp``; no firing before a
       reset pulse that closes a counted, checked revolution (none from the reset pulse that
       synchronizes, a spurious one included, nor from a revolution begun in SPINUP); count
       check at every reset pulse (short, long, missing reset pulse); resynchronization at
       the following reset pulse; a motor start just before a reset pulse with mark 0
       missing; TP_COUNT, SYNCED
   * - interval checks
     - intervals of MIN_INTERVAL - 1 (SHORT in E2), MIN_INTERVAL and MAX_INTERVAL (pass),
       no pulse for MAX_INTERVAL clocks (LONG in E1 + MAX_INTERVAL); no check in SPINUP,
       before the first pulse, or while not synchronized; LONG in the first checking clock;
       MAX_INTERVAL below, equal to and above STALL_TIME (SYNC then STALL; STALL alone);
       START refused with the reset values, so no line runs with an interval unchecked;
       STATUS.SYNC_FAULT for each kind and for two kinds in one clock
   * - firing
     - hammer on exactly at E+D for exactly T clocks for every column, at DELAY 3 and
       large values; lowest columns first; MAX_SIMUL 1 .. COLUMNS with several columns
       at one position; columns left over printed on later revolutions of the same
       position; LINE_REVS against the model; each column struck once per line
   * - sequencer
     - every transition and its exact clock; SPINUP_TIME, IDLE_TIME and FEED_TIME
       exact; colour set at the arm edge and cleared at line end; blank line; the line end
       at X = max(X0, E + MIN_INTERVAL), held past the last hammer by ``short_window``, and
       the feed from X + 1
   * - throughput
     - back-to-back lines with MAX_SIMUL not reached print in consecutive revolutions
       when the feed fits before the next reset pulse, and lose exactly one when it ends
       one clock too late, the line end counted from X = max(X0, E + MIN_INTERVAL)
   * - line buffer
     - writes to QUEUED and PRINTING banks refused; reload during printing; order of two
       queued banks and NEXT; release at line end; QUEUE of a bank with a bad entry
   * - QUEUE and STOP
     - QUEUE accepted at A-2 (flushed at A+1), at A+2 (kept, printed after START) and a
       request held through the STOP's ACK clock; QUEUE in the stall clock K (ERR), at
       K+2 (kept) and at K (flushed); QUEUE at an arm, a release and a SYNC cut-off edge
   * - errors
     - stall at exactly STALL_TIME clocks after the last timing pulse (and after motor
       start) with every output 0 the clock after; each SYNC kind during PRINT cuts the
       line off with hammers 0 at F+2, no LINE_DONE, no feed, bank still PRINTING, and
       the same line struck whole from the reset pulse after the one that resynchronizes;
       a fault in the clock X the line would end in (no LINE_DONE); an extra pulse that
       passes its own check, its hammer over before the real pulse shows it: no LINE_DONE
       for that strike; SYNC in ARMED keeps the line; SYNC in FEED lets the feed end
   * - STOP, START
     - STOP at random clocks in every state: outputs 0 from the clock after the ACK,
       both banks FREE; START with lines queued; START refused without a complete interval
       pair, a queued line then never printed; reconfigure between runs
   * - interrupts
     - per-cause enables, write-one-to-clear, set winning over a clear at the same edge,
       ``irq_o`` one clock after cause or enable
   * - reset in operation
     - reset while printing, feeding and spinning up: outputs 0 the clock after the reset
       edge, reset state afterwards

Bound checkers assert at every clock: no ``hammer_o`` bit is 1 while ``motor_o`` is 0
or the state is not PRINT; each ``hammer_o`` bit, once high, stays high exactly ON_TIME
clocks unless a line abort or a reset ends it; no pick starts more than MAX_SIMUL timers;
no ``line_done`` with ``sync_err``; no QUEUE at a flush edge; ``feed_o`` only in FEED and
``color_o`` only in ARMED or PRINT; ``tp_event``, ``rev_start`` and ``sync_err`` never
combine except ``tp_event`` with ``rev_start``; a bank is PRINTING exactly when the state
is ARMED or PRINT, and never both; no entry or ATTR write to a bank that is
not FREE; one response per accepted request; ``rev_start`` only after a reset pulse that
found the tracker synchronized with POSITIONS pulses counted in a revolution begun at speed
with a timing pulse seen; ``short_window`` equal to gap + 1 < MIN_INTERVAL; ``line_done``
only with the scheduler idle and ``short_window`` low, and always then in PRINT unless a
SYNC fault or a stop comes first; RUNNING only while MAX_INTERVAL < 2 * MIN_INTERVAL.

Cover points
~~~~~~~~~~~~

``cover property`` statements in a cover-point checker bound into ``pundit_drum``, read
from the coverage data; every one must be hit at some COLUMNS. "Fault" is a clock F+1 with
``sync_err``; A, K, F and R are the clocks of *Line buffer* and *A SYNC fault while
printing*.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - cover points
     - event
   * - ``c_state_idle``, ``c_state_spinup``, ``c_state_ready``, ``c_state_armed``,
       ``c_state_print``, ``c_state_feed``, ``c_state_stopped`` (7)
     - each sequencer state entered
   * - ``c_stop_in_idle``, ``c_stop_in_spinup``, ``c_stop_in_ready``, ``c_stop_in_armed``,
       ``c_stop_in_print``, ``c_stop_in_feed`` (6)
     - STOP taking IDLE, SPINUP, READY, ARMED, PRINT and FEED to STOPPED
   * - ``c_stall_in_spinup``, ``c_stall_in_ready``, ``c_stall_in_armed``,
       ``c_stall_in_print``, ``c_stall_in_feed`` (5)
     - a stall in SPINUP, READY, ARMED, PRINT and FEED
   * - ``c_reset_in_idle``, ``c_reset_in_spinup``, ``c_reset_in_ready``,
       ``c_reset_in_armed``, ``c_reset_in_print``, ``c_reset_in_feed``,
       ``c_reset_in_stopped`` (7)
     - ``rst_i`` in each state
   * - ``c_sync_count_in_spinup``, ``c_sync_count_in_ready``, ``c_sync_count_in_armed``,
       ``c_sync_count_in_print``, ``c_sync_count_in_feed``, ``c_sync_extra_in_spinup``,
       ``c_sync_extra_in_ready``, ``c_sync_extra_in_armed``, ``c_sync_extra_in_print``,
       ``c_sync_extra_in_feed`` (10)
     - a COUNT and an EXTRA fault in SPINUP, READY, ARMED, PRINT and FEED
   * - ``c_sync_short_in_ready``, ``c_sync_short_in_armed``, ``c_sync_short_in_print``,
       ``c_sync_short_in_feed``, ``c_sync_long_in_ready``, ``c_sync_long_in_armed``,
       ``c_sync_long_in_print``, ``c_sync_long_in_feed`` (8)
     - a SHORT and a LONG fault in READY, ARMED, PRINT and FEED
   * - ``c_sync_short_start``, ``c_sync_long_start`` (2)
     - the fault in PRINT before the line's first timer starts
   * - ``c_sync_count_middle``, ``c_sync_extra_middle``, ``c_sync_short_middle``,
       ``c_sync_long_middle`` (4)
     - the fault in PRINT with columns struck and columns still to print, each kind
   * - ``c_sync_count_end``, ``c_sync_extra_end``, ``c_sync_short_end``, ``c_sync_long_end``
       (4)
     - the fault in PRINT with no column left and a timer busy (the last hammer cut off)
   * - ``c_sync_cut_on``, ``c_sync_cut_delay``
     - a hammer on at F+1 cut off at F+2; a timer in its DELAY cleared at F+2
   * - ``c_sync_at_idle``
     - ``sync_err`` in the clock the scheduler is idle in PRINT (no LINE_DONE)
   * - ``c_sync_two_kinds``
     - two kinds match in one clock (the lower reported)
   * - ``c_sync_unsynced_extra``
     - EXTRA while not synchronized (no reset pulse for POSITIONS + 1 pulses)
   * - ``c_long_first_check``
     - LONG in the first checking clock (the gap already MAX_INTERVAL or more)
   * - ``c_long_then_stall``, ``c_long_at_stall``
     - LONG and a later stall of the same gap; MAX_INTERVAL = STALL_TIME, stall alone
   * - ``c_interval_min``, ``c_interval_max``
     - a checked interval of exactly MIN_INTERVAL and of exactly MAX_INTERVAL, no fault
   * - ``c_restrike_done``, ``c_restrike_twice``
     - a cut-off line later ending with LINE_DONE; a line cut off twice running
   * - ``c_cap_reached``, ``c_cap_busy_full``
     - a pick with more matches than room; a pick with matches and no room at all (every
       allowed timer busy from earlier pulses)
   * - ``c_column_waits_rev``
     - a column still to print at a ``rev_start`` in PRINT, picked later in the same line
   * - ``c_line_revs_max``
     - LINE_REVS at 31
   * - ``c_line_red``, ``c_line_black``, ``c_red_after_black``, ``c_blank_line``
     - a line armed with RED 1, with RED 0; a red line armed at the end of a black one's
       feed; a line with no PRINT entry reaching FEED
   * - ``c_feed_fits``, ``c_feed_late``
     - the next line's ``line_start`` in the revolution after the feed; one revolution later
   * - ``c_rp_with_tp``, ``c_rp_before_tp``
     - position 0's timing edge in the reset pulse's clock, and after it (the reset pulse's
       own filtered edge marks it: one that synchronizes gives no ``rev_start``)
   * - ``c_line_end_delayed``
     - a line end held by ``short_window``: ``line_done`` with the scheduler idle in PRINT
       in the clock before (X > X0)
   * - ``c_sync_then_rev_start``, ``c_sync_in_armed``, ``c_unchecked_rev_waits``
     - a synchronizing reset pulse followed by ``rev_start`` at the next; a reset pulse
       that synchronizes with a line armed (no line start); a reset pulse that closes a
       counted revolution begun in SPINUP or before a timing pulse was seen, with a line
       armed (no ``rev_start``)
   * - ``c_queue_before_stop``, ``c_queue_after_stop``
     - a QUEUE accepted at A-2 (flushed at A+1); at A+2 (kept in STOPPED)
   * - ``c_queue_in_stall``, ``c_queue_after_stall``, ``c_queue_before_stall``
     - a QUEUE request in clock K (ERR); accepted at K+2 (kept); accepted at K (flushed)
   * - ``c_queue_at_arm``, ``c_queue_at_release``, ``c_queue_at_cut``
     - a QUEUE accepted at an arm edge, a LINE_DONE edge and an F+2 edge
   * - ``c_two_queued``, ``c_start_with_two``
     - both banks QUEUED; START with both QUEUED
   * - ``c_irq_line_done``, ``c_irq_stall``, ``c_irq_sync`` (3), ``c_cause_set_and_clear``
     - ``irq_o`` rising for each cause; a cause set at the edge of its clear
   * - ``c_err_unmapped``, ``c_err_partial_select``, ``c_err_read_only``,
       ``c_err_bank_not_free``, ``c_err_command_clash``, ``c_err_queue_not_free``,
       ``c_err_queue_bad_bank``, ``c_err_queue_stop_clock``, ``c_err_setting_running``,
       ``c_err_positions_busy``, ``c_err_out_of_range``, ``c_err_start_intervals`` (12)
     - ERR for: unmapped, partial select, read-only, bank not FREE, command clash, QUEUE of
       a bank not FREE, QUEUE of a bad bank, QUEUE in a stop clock, setting while RUNNING,
       POSITIONS with a bank not FREE, value out of range (one point for any register),
       START while MAX_INTERVAL >= 2 * MIN_INTERVAL

Formal properties
~~~~~~~~~~~~~~~~~

SymbiYosys (``mode prove``, ``abc pdr``, so unbounded) on a harness of the whole
``pundit_drum`` at COLUMNS = 4: ``tp_i``, ``rp_i`` and the Wishbone inputs free, the
family's master assumption on the bus, reset free after the first clock. Each property is
one expression over ports, interface signals and a few history registers in the property
module, and the same property is a concurrent assertion in a checker bound into every
simulation. An undecided proof or a time-out fails.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - property
     - meaning
   * - ``busy_le_max_simul``
     - the number of busy pulse timers never exceeds MAX_SIMUL
   * - ``on_time_max``
     - no ``hammer_o`` bit is high for more than ON_TIME clocks running (ON_TIME as at the
       edge it rose at)
   * - ``on_time_exact``
     - a ``hammer_o`` bit that falls without ``line_abort`` or reset in the clock before was
       high exactly ON_TIME clocks (as above)
   * - ``delay_exact``
     - a ``hammer_o`` bit rises only DELAY clocks after a filtered timing edge whose
       ``tp_event`` picked that column (its timer started DELAY - 3 clocks before; DELAY as
       in the pick clock), with no line abort or reset in between
   * - ``no_hammer_outside_print``
     - ``hammer_o`` is 0 unless the state is PRINT and ``motor_o`` is 1
   * - ``outputs_off_after_stop``
     - every drum output is 0 in the clock after a clock with ``stall``, after the ACK clock
       of an accepted STOP that found RUNNING 1, and after a reset edge
   * - ``sync_cuts_hammers``
     - every ``hammer_o`` bit is 0 in the clock after a ``sync_err`` clock in PRINT
   * - ``no_done_on_sync``
     - ``line_done`` is never high with ``sync_err``
   * - ``queue_kept``
     - a QUEUED bank becomes PRINTING only by an arm of that bank and FREE only by a flush
       (a reset edge is one)
   * - ``printing_kept``
     - a PRINTING bank leaves PRINTING only to FREE, by ``line_done`` or a flush (a reset
       edge is one)
   * - ``done_once``
     - between an arm of bank b and the next arm of b, at most one ``line_done``
   * - ``strike_once``
     - no column's timer starts twice between two ``line_start`` strobes
   * - ``no_queue_at_flush``
     - ``queue_we`` is never high with ``flush``
   * - ``events_exclusive``
     - ``sync_err`` never with ``tp_event`` or ``rev_start``

What the tests must show
~~~~~~~~~~~~~~~~~~~~~~~~

* The drum plant gives, at speed with the worked example's ratios (MIN_INTERVAL and
  MAX_INTERVAL from the nominal period, tolerance and jitter), an extra pulse, an early
  pulse (one mark moved forward by more than the tolerance) and a missing pulse, each at
  the start (before the first strike), the middle and the end (the last hammer on) of a
  line, and in the first and second half of an interval: the kind in STATUS.SYNC_FAULT,
  SYNC at F+2, every hammer 0 from F+2, no hammer at all from F+2 until R2+2, no
  LINE_DONE and no feed for the cut line, and the whole line struck on its characters
  after R2+2. A late pulse and a missing reset pulse likewise. The measured F+2 is printed
  per kind.
* START is refused (ERR, RUNNING 0, no side effect) with the reset values of MIN_INTERVAL
  and MAX_INTERVAL and with every pair whose MAX_INTERVAL is at least twice MIN_INTERVAL;
  every test that runs the drum writes a pair worked out as the chapter does.
* No line struck from a wrongly numbered or extra pulse reports LINE_DONE, each case with
  its clocks from this chapter: a missing mark that only the count would find (START
  refused), an extra pulse that passes its own check, a spurious reset pulse that
  synchronizes, and a motor start just before a reset pulse with mark 0 missing; each line
  then prints on its character from a reset pulse that closes a counted, checked
  revolution.
* The random test runs at least 300 lines per named seed at each COLUMNS, with QUEUEs,
  STOPs, STARTs, reconfiguration between runs and plant faults (extra, early, missing and
  late pulses, jams) at random clocks, comparing every output with the model in every
  clock and every completed line's strikes with its entries on the plant; it prints the
  lines, faults, cut-offs and stops it made.
* Every cover point above is hit; the cover-point checker fails the coverage run on a
  point without a label.

Verification
------------

The bench is a C++ Verilator harness at the ``pundit_drum`` top, in ``tests/drum/``, built
once per COLUMNS = 1, 16 and 24 (``make test-drum``). Every test starts from random initial
state (``--x-initial unique``, ``+verilator+rand+reset+2``, a named seed per test) with every
bound checker on, and prints one ``PASS drum.NAME COLUMNS=N`` or ``FAIL`` line with its
measured figures.

The model, the plant and the tests follow this revision of the chapter: the four SYNC
fault kinds with the interval checks, STATUS.SYNC_FAULT, the re-strike of a line cut off
by a SYNC fault, a SYNC fault winning over the scheduler going idle, the QUEUE refusal in a
stop clock, ``rev_start`` only at a reset pulse that closes a counted revolution begun at
speed with a timing pulse seen, the line end at X = max(X0, E + MIN_INTERVAL) and START
refused while MAX_INTERVAL >= 2 * MIN_INTERVAL. Every test that runs the drum writes an
interval pair worked out as *Choosing MIN_INTERVAL and MAX_INTERVAL* does from its drum's
period (10% tolerance, 4 clocks of jitter unless it says otherwise).

The cover points of *Cover points* are the labelled cover properties of
``tests/drum/checkers/pdrum_cover_points.sv``, bound into every test build; they are judged
from the merged coverage data by ``make coverage-drum``, not by ``make test-drum``. One run
of ``make coverage-drum`` on this revision's RTL: PASS, lines 100.0%, branches 100.0%, 107
of 107 cover points hit.

::

   named seed ──► Harness ──────────────────────────────────────────────┐
                   │ Wishbone BFM ──wb_*──►┌─────────────┐               │
                   │                       │ pundit_drum │──hammer_o──┐  │ every output,
                   │ drum plant ──tp_i,rp_i►│  + bound    │──motor_o───┤  │ every clock
                   │   ▲                    │  checkers   │──color, feed, irq, wb_*
                   │   └──── motor_o, hammer_o ◄─────────┘            │  ▼
                   └─ same inputs ─► reference model (this chapter) ──► compare

* **Reference model** (``drum_model``): the cycle model of this chapter, clock by clock:
  front end, refusal rules, sensor filters, tracker, line buffer, scheduler with its pulse
  timers, sequencer and interrupts. It takes the same inputs as the DUT at each edge; every
  output (``hammer_o``, ``color_o``, ``feed_o``, ``motor_o``, ``irq_o``, ``wb_ack_o``,
  ``wb_err_o``, ``wb_dat_o``) is compared in every clock from the first reset edge on, so
  every STATUS read is checked against the model in its accepting clock. A test of the
  model alone checks it against the chapter's figures (filter table, START refused at the
  reset values and at 360/720, the line at the reset pulse after the synchronizing one, E+D,
  X+1 with X = E + MIN_INTERVAL, LONG at E1 + MAX_INTERVAL, M+S-1).
* **Drum plant** (``drum_plant``): a drum turning under ``motor_o`` at a programmable period
  per mark, with spin-up and coast, a fixed per-mark jitter, chatter after each sensor edge,
  forced glitches and gaps (on either sensor), a jam, missing, extra, early and late timing
  marks, missing and spurious reset marks, one revolution's reset mark moved early or late,
  and a drum that turns with the motor off. It
  records every hammer pulse with the drum angle at its
  first clock and the character under the hammer; the strike offset of the mechanism is set
  from N and DELAY, so a strike is on its character only if it lands at c + N + 1 + DELAY.
* **SYNC watch** (``drum_support``): records every SYNC fault the model finds (its clock F,
  kind, state, the line's phase: start, middle, end or the scheduler idle) and checks at the
  ports what the chapter then requires: for a fault in PRINT, the state ARMED and the bank
  still PRINTING at F+2, SYNC and STATUS.SYNC_FAULT from F+2, ``irq_o`` at F+3 when SYNC is
  enabled, every hammer 0 and no feed or LINE_DONE from F+2 until the re-strike's first
  PRINT clock, no LINE_DONE at the edge that ends F; the tests then check the re-strike's
  strikes on the plant, the whole line on its characters.
* **BFM**: Wishbone B4 classic master with idle clocks of CYC or STB alone, back-to-back
  blocks and cycle aborts; it checks one wait state, one response per strobe and ERR data 0.

.. list-table:: tests (each runs at COLUMNS = 1, 16 and 24)
   :header-rows: 1
   :widths: 20 80

   * - test
     - checks
   * - model_figures
     - the model alone against the chapter's filter table, START refusal, line start,
       firing pipeline, line end, LONG, feed and stall clocks
   * - registers, bus
     - reset words, every writable field and its unlisted bits, COMMAND reads 0, PARAMS;
       back-to-back blocks, cycle abort with and without STB, no response to CYC or STB alone
   * - refused
     - every refused kind at its boundary (POSITIONS 16/17, DELAY 2/3, POS = POSITIONS-1 and
       POSITIONS, sel not 1111, read-only, gaps, k = COLUMNS, settings while RUNNING, QUEUED
       and PRINTING banks): ERR and an unchanged snapshot of every word and output
   * - start_refused
     - START and START with QUEUE refused at MIN_INTERVAL / MAX_INTERVAL 1 / 268,435,455 (the
       reset values), 360/720, 1/2 and 134,217,727/268,435,455, written in either order: ERR,
       RUNNING 0, an unchanged snapshot, and a line queued on a turning drum never printed;
       accepted at 360/719 (the queued line then prints whole), 1/1, 100/1 and
       134,217,728/268,435,455
   * - glitch_filter
     - N = 1, 2 and one from the seed, both sensors: through STATUS (N gives an edge, N-1
       none; a gap of N-1 keeps one edge, N gives two) and on a turning drum (an unseen
       glitch or gap leaves every strike exact, a seen one is a SYNC error)
   * - every_column
     - each column struck once on its character, at c + N + 1 + D for exactly T clocks, at
       DELAY 3, 23 and 1,500; reset pulse before and in the same clock as position 0
   * - max_simul, busy_timers
     - every MAX_SIMUL from 1 to COLUMNS and 31 with the whole line on one position:
       LINE_REVS = ceil(n / MAX_SIMUL), lowest columns first, peak hammers; timers still
       busy from the previous position take from the cap
   * - line_revs_max
     - a DELAY of 35 revolutions (4 marks of 32 clocks) keeps one timer busy while reset
       pulses pass: LINE_REVS saturates at 31 and never goes above it, and the strike still
       lands on its character at E + D
   * - colour_feed
     - motor from the QUEUE edge + 1, colour SPINUP_TIME + 1 later and off at X + 1, feed
       X + 1 for FEED_TIME with X = max(X0, E + MIN_INTERVAL) past the last hammer; a blank
       line (X0 = R + 2, position 15's pulse less than MIN_INTERVAL before it) feeds from
       E + MIN_INTERVAL + 1; IDLE_TIME
   * - back_to_back, throughput
     - six lines, each loaded while the other bank prints; the feed that just fits with X =
       E + MIN_INTERVAL (lines one revolution apart), one clock longer, and the one that fit
       with the line end at X0 (both two revolutions apart)
   * - stall
     - a jam after every position while printing (MAX_INTERVAL = STALL_TIME = 100, so the
       stall comes alone) and in SPINUP, READY, ARMED and FEED: outputs off at T + S + 1
       (M + S from motor start), STALL, irq, banks FREE, no hammer until a restart; QUEUE in
       the stall clock refused
   * - sync_errors
     - a missing or an extra timing pulse at each of the 16 positions and a missing reset
       pulse at speed (MIN_INTERVAL 53, MAX_INTERVAL 75: LONG or SHORT, EXTRA for an extra
       pulse after position 15), each kind as expected and SYNC set; a line cut off (32 of
       the 34 cases) gets no LINE_DONE and is struck again whole with no new QUEUE, under the
       SYNC watch; a line that ended before the fault was found (1 case, allowed only for the
       missing reset pulse, which leaves every pulse of the line numbered right) is queued
       again and printed whole; a SYNC fault in ARMED (LONG) keeps the armed line, which
       prints whole
   * - sync_kinds
     - at speed (64 clocks a mark, MIN_INTERVAL 53, MAX_INTERVAL 75, filters 8, DELAY 40,
       ON_TIME 60): an extra pulse in the first and second half of an interval, an early, a
       late and a missing mark, an early and a missing reset pulse, each placed at the
       start, the middle (COLUMNS 16 and 24) and the end of a line, plus a missing mark in
       a line of two revolutions (LONG in the middle) and an extra pulse passing its own
       interval check: the kind, the line's phase at F+1 (from the SYNC watch), the fault
       clock against its rule (a filtered edge N + 1 after a sensor edge; LONG at E1 +
       MAX_INTERVAL), STATUS.SYNC_FAULT and SYNC through the bus, one fault per loss of
       synchronization, and the cut-off line struck again whole; F+2 printed per kind
   * - sync_states
     - faults outside PRINT only set SYNC and STATUS.SYNC_FAULT: in SPINUP COUNT and EXTRA,
       and an early or late mark unchecked (no fault); in READY, ARMED and FEED each of
       COUNT, EXTRA, SHORT and LONG; ARMED keeps its line, which prints whole from the reset
       pulse after the one that resynchronizes; FEED runs exactly FEED_TIME clocks to its
       end; the next line prints whole
   * - sync_intervals
     - on an exactly periodic drum: MIN_INTERVAL = MAX_INTERVAL = 64 passes with intervals
       checked at both limits; MIN_INTERVAL 65 (MAX_INTERVAL 75) gives SHORT and MAX_INTERVAL
       63 (MIN_INTERVAL 53) LONG at the first checked interval; a jam 300 clocks before READY gives LONG in READY's first
       clock; an extra pulse after position 15 matches EXTRA and SHORT in one clock and
       EXTRA is reported; no reset pulse for three revolutions gives EXTRA at least twice
       while not synchronized
   * - gap_vs_stall
     - a drum that stops after a timing pulse: STALL_TIME S = 600 with MAX_INTERVAL G = 75
       gives one LONG (the line cut) and the stall S - G clocks later, SYNC and STALL; at
       S = 100, G = S and G = S + 5 (below 2 * MIN_INTERVAL, which START requires) give
       STALL alone; STOPPED with the bank FREE
   * - restrike
     - a line cut off twice running (a missing mark in the line's revolution and in the
       re-strike's), then struck whole, LINE_REVS of the re-strike alone (2: its line end
       at position 15's pulse + MIN_INTERVAL waits past the next reset pulse); an early pulse
       forced so that ``sync_err`` is high in clock X = E + MIN_INTERVAL, the clock the line
       would end: cut at idle, no LINE_DONE, struck again whole; a QUEUE of the other bank
       accepted at that fault's F+2 edge, printed next in queue order
   * - start_refused_missing_mark, extra_pulse_before_line_end, spurious_reset_pulse,
       motor_start_before_reset
     - lines a wrongly numbered or an extra pulse could misprint, on a drum of 8 marks of 400
       clocks (20 clocks high, the reset pulse 100 clocks before position 0's), POSITIONS 8,
       MAX_SIMUL 4, filters 4, DELAY 10, ON_TIME 20, FEED_TIME 300, column 0 alone to print;
       each checks at the ports and against the model every strike (clock, length, character),
       the SYNC faults with their clocks, the line start and the line end (``line_done`` in X,
       ``feed_o`` from X + 1, ``irq_o`` from X + 2) at the clocks this chapter gives. A mark
       missing in the line's revolution with MIN_INTERVAL / MAX_INTERVAL at the reset values
       and at 360/720: START refused, the queued line never printed, no LINE_DONE; at 360/719
       LONG cuts the line before its strike and it prints at the reset pulse after the one
       that resynchronizes. An extra pulse 365 clocks after mark 3 (DELAY 3, ON_TIME 5,
       360/440, position 4): in the line's revolution its strike ends 27 clocks before the real
       mark 4 shows it extra, the line waits for ``short_window``, is cut there (SHORT) and
       re-struck; in the revolution before, the waiting line is not struck from it. A spurious
       reset pulse half an interval after mark 2 (the real one absent, SPINUP_TIME 20,
       position 1): it synchronizes with every interval legal but starts no line; then EXTRA
       (no real reset pulse next) or COUNT (the real one at the end of the revolution), and
       the line prints at position 1 two reset pulses later. A drum already turning, its reset
       pulse 300 clocks before position 0, the QUEUE just after a mark 7 (the motor starts
       about 90 clocks before the reset pulse), mark 0 missing (position 0): the unchecked
       first pulse and the synchronizing reset pulse start no line, COUNT at the next, the
       line prints position 0's character from a counted revolution
   * - queue_stop_edge
     - a QUEUE accepted at A - 2 of a STOP (QUEUED, then FREE at the flush edge A + 1); a
       QUEUE held through the STOP's ACK clock, accepted at A + 2, kept in STOPPED and
       printed after the next START; around a stall clock K: a QUEUE accepted at K flushed
       at K + 1, one requested in K answered ERR, one accepted at K + 2 kept and printed
       after START
   * - queue_at_edges
     - a QUEUE accepted at a LINE_DONE (release) edge and one at an arm edge; both banks
       then print whole in the order queued
   * - stop_start, interrupts
     - STOP in every state, outputs 0 the clock after the ACK; START with two queued banks in
       queue order; reconfiguring between runs; enables, write-one-to-clear, set winning over
       a clear at the same edge, ``irq_o`` one clock after
   * - reset_in_operation, random_init
     - reset in a strike, a feed and a spin-up; five seeds from random initial state
   * - random_lines
     - three named seeds (carbon, journal, kestrel), each until 300 lines have ended with
       LINE_DONE and been checked: settings drawn per run (POSITIONS 4 .. 10, 40 .. 72
       clocks a mark, N, MAX_SIMUL, DELAY, ON_TIME, FEED_TIME, SPINUP_TIME, IDLE_TIME, the
       interval limits worked out as the chapter does for three runs in four, MAX_INTERVAL
       widened to 2 * MIN_INTERVAL - 1, the widest pair START takes, otherwise) with a drum
       to match (jitter, bounce, spin-up); random lines loaded and queued into whichever bank
       is free; STOPs, STARTs, reconfiguration between runs, resets in operation, jams, and
       plant faults at random clocks (extra, early, late and missing marks with the worked
       limits, missing reset pulses in every run);
       every output compared with the model in every clock, every completed line's strikes
       checked on the plant (each PRINT column once, on its character, ON_TIME long, at
       c + N + 1 + DELAY) except lines that ended while the drum was jammed; prints the
       lines, queues, faults, cut-offs, stops, stalls, resets and runs
   * - random_single_faults
     - three named seeds (cam, pawl, detent), each until 300 lines have ended with LINE_DONE,
       with one plant fault at a time, at least 3, 1.5 or 1.05 revolutions (by seed) after
       the last: a missing, extra (anywhere in the interval), early or late timing mark, or a
       spurious, missing, early or late reset pulse (one revolution's reset pulse moved by
       0.1 .. 1.6 marks); settings and drum drawn per run as for random_lines, the runs taking
       in turn the worked interval pair, the widest pair START takes, and that pair with
       STALL_TIME at or below MAX_INTERVAL (above every real interval); STOPs and STARTs;
       every output compared with the model in every clock; the attempt that reports
       LINE_DONE (the strikes after its line start) checked on the plant as in random_lines;
       every line cut by a SYNC fault followed to a new line start and the LINE_DONE of the
       same bank and entries, or to a stop that abandons it; a cut attempt's strikes within
       MAX_INTERVAL - MIN_INTERVAL clocks of drum travel of their characters; prints lines and
       runs per pair, faults per kind, SYNC faults per kind, cuts, re-strikes, stalls and stops

.. list-table:: bound checkers (``tests/drum/checkers/``, ``tests/common/checkers/``)
   :header-rows: 1
   :widths: 28 72

   * - checker
     - asserts
   * - pdrum_port_checker
     - no hammer without ``motor_o`` or outside PRINT; each hammer on exactly ON_TIME clocks
       unless a line abort ends it; never more hammers on than MAX_SIMUL; no hammer after a
       stall or a line abort until the next line starts; every hammer off in the clock
       after a SYNC fault in PRINT (F+2); every drum output off in the clock after a stall;
       feed only in FEED, colour only in ARMED and PRINT; one response per strobe; outputs 0
       after a reset edge
   * - pdrum_unit_checker
     - tracker events combine only as ``tp_event`` with ``rev_start``; a bank PRINTING exactly
       in ARMED and PRINT, never both; no entry, ATTR or QUEUE to a bank not FREE; no QUEUE
       at a flush edge; no LINE_DONE with a SYNC fault; the SYNC kind one of COUNT, EXTRA,
       SHORT and LONG with ``sync_err`` and NONE without it; a line cut off by a SYNC fault
       in PRINT back in ARMED (or STOPPED, if a stop wins) with its bank kept (no release);
       line start, LINE_DONE and line abort only in their states; ``rev_start`` only after a
       reset pulse that found the tracker synchronized with POSITIONS pulses counted, in a
       revolution begun at speed with a timing pulse seen (shadows of the chapter's gap
       counter, seen flag and checked revolution); ``short_window`` = gap + 1 <
       MIN_INTERVAL while the motor runs; ``line_done`` only with the scheduler idle and
       ``short_window`` low, and always then in PRINT with no SYNC fault, stall or STOP;
       RUNNING only while MAX_INTERVAL < 2 * MIN_INTERVAL
   * - pcom_wb_checker
     - the family's front-end rules on ``pcom_reg_if`` and the bus
   * - pdrum_formal_twins
     - the fourteen properties of *Formal properties* as concurrent assertions, and the
       classic master on the bench's bus (see *Formal proofs*)
   * - pdrum_cover_points
     - no assertion: the cover points of *Cover points* as labelled cover properties

Measured by one run of ``make test-drum`` on this revision's RTL (99 PASS, 0 FAIL: 33 tests
at each of COLUMNS 1, 16 and 24, ``filter_fields`` of *Mutants* included), the same at
every COLUMNS, from the tests' PASS lines:

.. list-table::
   :header-rows: 1
   :widths: 52 18 30

   * - figure (test)
     - measured
     - from this chapter
   * - lines per revolution, feed that fits: FEED_TIME 183 at 64 clocks per mark, 16
       marks, last strike at position 12, MIN_INTERVAL 53 (throughput)
     - 1.00
     - 1
   * - the same with FEED_TIME 184 (throughput)
     - 0.50
     - 1/2
   * - the same with FEED_TIME 193, the fit of a line end at X0 = E + D + T (throughput)
     - 0.50
     - 1/2
   * - SHORT, EXTRA, COUNT: F+2 after the sensor edge of the pulse found (sync_kinds,
       N = 8)
     - 11 clocks
     - N + 1 + 2
   * - LONG: F+2 after the sensor edge of the last good pulse (sync_kinds, N = 8,
       MAX_INTERVAL 75)
     - 86 clocks
     - N + 1 + MAX_INTERVAL + 2
   * - LONG to stall on one gap (gap_vs_stall, G = MAX_INTERVAL 75, S = STALL_TIME 600)
     - 525 clocks
     - S - G
   * - sync_kinds cases passed at COLUMNS 1 / 16 / 24
     - 12 / 21 / 21
     - all (COLUMNS 1 has no middle of a line)

The F+2 figures are for every injection of their kind: an extra pulse and an early mark
(SHORT), an early reset pulse (COUNT), a missing reset pulse (EXTRA), a late and a missing
mark (LONG).

``random_lines``, per named seed (lines: completed and checked on the plant; a line that
ended while the drum was jammed is counted apart and not checked):

======= ======= ===== ====== ====== ====== ====== ==== ===== ====== ==== =======
COLUMNS seed    lines jammed QUEUEs plant  SYNC   cut  STOPs stalls runs clocks
                      lines         faults faults offs
======= ======= ===== ====== ====== ====== ====== ==== ===== ====== ==== =======
1       carbon  300   1      485    410    370    53   63    30     16   446,660
1       journal 300   1      467    333    318    55   52    29     20   399,023
1       kestrel 300   5      505    342    304    41   60    37     15   409,338
16      carbon  300   0      598    599    539    173  102   43     33   734,678
16      journal 300   0      597    568    520    197  89    55     30   682,931
16      kestrel 300   4      538    421    405    139  92    29     21   503,919
24      carbon  300   1      531    491    453    145  79    33     26   563,204
24      journal 300   1      551    399    367    106  71    51     20   517,407
24      kestrel 300   3      604    600    533    135  89    60     27   666,969
======= ======= ===== ====== ====== ====== ====== ==== ===== ====== ==== =======

Resets in operation per seed: 3, 3, 6 (COLUMNS 1), 6, 6, 1 (16) and 6, 6, 5 (24); the
model counted exactly one stall per jam of the plant.

Known limitations of the tests and of the chapter's rules:

* With the interval checks on, a timing mark missing just before the reset pulse (position
  POSITIONS - 1) gives two SYNC faults: LONG where the mark is missing, and LONG again in
  the first checking clock after the reset pulse resynchronizes, because the gap since the
  last timing pulse already exceeds MAX_INTERVAL then. An extra pulse just before the
  reset pulse likewise gives two: EXTRA, then SHORT at position 0, whose interval counts
  from the extra pulse. The second fault comes with the line already ARMED and undoes the
  synchronization the reset pulse had just made, so the line starts two reset pulses after
  the next one, a revolution later than after a single fault. The model and the RTL agree
  on it clock by clock; ``sync_errors`` at speed meets it at position 15, and the SYNC
  watch follows a re-strike that is cut again to the attempt that ends.
* The interval checks find each missing, extra, early and late mark alone. Two faults in
  one interval can add up to a legal one when MAX_INTERVAL is near its limit: with the
  widest pair START takes (MAX_INTERVAL = 2 * MIN_INTERVAL - 1) a missing mark followed by
  the next mark 0.35 of an interval early gives one interval of 1.65 nominal intervals,
  which passes both checks and numbers the early mark as the missing one; a line struck
  from it ends with LINE_DONE, and only the count at the next reset pulse shows the fault.
  ``random_lines`` met it (a column struck 0.35 of a mark off its character) and gives its
  widest-pair runs only faults that keep the numbering; with the worked limits (MAX_INTERVAL
  about 1.1 nominal intervals) every pair of such faults in one interval is still found.
* The fault-placement cover points (the ten start, middle and end points
  ``c_sync_short_start`` .. ``c_sync_long_end``, ``c_sync_cut_delay``, ``c_cap_reached``,
  ``c_cap_busy_full``, ``c_column_waits_rev``) and the interval ones (``c_sync_two_kinds``,
  ``c_long_first_check``, ``c_long_then_stall``, ``c_long_at_stall``, ``c_interval_min``,
  ``c_interval_max``) classify the events with bench-side copies of the scheduler (columns
  to print, pulse timers, the pick) and of the gap counter inside ``pdrum_cover_points``,
  built from the chapter's cycle model; no assertion compares these copies with the RTL's
  own state, so such a point is hit by the event as the chapter describes it, not as read
  from the RTL. The gap counter, seen flag and checked revolution copied in
  ``pdrum_unit_checker`` are compared, through ``short_window`` and ``rev_start``.

Formal proofs
~~~~~~~~~~~~~

``make formal-drum`` (part of ``make formal``) runs ``tests/drum/formal/drum.sby``, one task
per property of *Formal properties*, each ``mode prove`` with ``abc pdr``: a pass is
unbounded, and a counterexample, an undecided proof or a time-out (300 s a task) fails. Yosys
reads the whole ``pundit_drum`` at COLUMNS = 4 through ``read_slang`` with
``pdrum_formal_props`` (``tests/drum/formal/pdrum_formal_props.sv``) bound into it:

* free: ``tp_i``, ``rp_i`` and every Wishbone input in every clock; ``rst_i`` after the
  first clock, which is in reset;
* assumed: the family's classic master alone (with CYC high, a strobe without a response
  holds STB, ADR, SEL, WE and, for a write, DAT into the next clock; CYC may drop at any
  clock);
* not constrained or abstracted: every register value the bus can write, from the reset
  values, and every counter at its full width (20-bit DELAY, ON_TIME and pulse timers,
  28-bit intervals, gap counter and STALL_TIME, 32-bit IDLE_TIME and sequencer count).
  No property needed a stated limit on a setting, and nothing is cut.

Each property is one immediate assertion over ports, interface signals and history
registers. The counting ones are in ``tests/drum/checkers/pdrum_formal_twins_history.sv``,
shared with the twins, and follow *Firing*, not the timer: a pick of column k in clock E+2
(a ``tp_event`` of clock E+1, a filtered edge in clock E) loads DELAY - 4 and counts down,
so it runs out (all ones) in clock E+DELAY, the only clock the hammer may rise in; ON_TIME -
1 in the rise clock counts down while the hammer is on, so the hammer must be off in the
clock it runs out and must not fall before it unless a line abort or a reset came. Besides
the interfaces the proofs read ``u_sched.sel`` (the timer starts) and ``u_sched.busy``.

The three timing tasks prove, in the same run as their property, twelve invariants
(``h_*``) that close the induction: a timer's hammer flop is its ON state, its state 3 is
never used, a busy timer's column is no longer to print and a busy timer is only in PRINT,
an on count is never all ones, the two history counts equal the timer's count in ON and in
its DELAY wait, ON_TIME is not 0 and DELAY at least 3, and a pick follows a ``tp_event``
that follows a filtered edge. They read ``u_sched.pick_q``, ``u_sched.todo_q`` and each
timer's ``state_q`` and ``count_q``, so that bind names four timers (COLUMNS = 4). They are
asserted, never assumed: a task passes only if they hold too. Without them abc pdr had not
decided ``on_time_max``, ``on_time_exact`` or ``delay_exact`` after 300 s.

``done_once`` proves two more in the same run (``hb_*``): a PRINTING bank is the one the
line buffer's printing-bank register names, in ARMED or PRINT only, and a bank whose line
has ended since its arm is no longer PRINTING. They read ``u_lbuf.print_q`` and are
asserted, never assumed; ``done_once`` follows from the second. Without them the task's run
time varied from run to run, as sby runs abc pdr with its anytime schedule (``pdr -l``),
whose course differs between runs of one model: 57 to 102 s in twelve runs side by side on
this machine, and more than 300 s once beside the rest of ``make ci``. With them, twelve
runs side by side took 6 to 8 s each.

One run of ``make formal-drum FORMAL_JOBS=4`` on this revision: 14 of 14 PASS in 42 s; per
task (clock seconds, four at a time on a shared machine):

=============================== ===== =============================== =====
task                            s     task                            s
=============================== ===== =============================== =====
busy_le_max_simul               7     queue_kept                      10
on_time_max                     15    printing_kept                   7
on_time_exact                   21    done_once                       8
delay_exact                     26    strike_once                     8
no_hammer_outside_print         6     no_queue_at_flush               6
outputs_off_after_stop          8     events_exclusive                6
sync_cuts_hammers               7     no_done_on_sync                 8
=============================== ===== =============================== =====

The proofs are not vacuous: on copies of the RTL with a planted fault (never in the
product), ON_TIME loaded for ON_TIME - 1 fails ``on_time_max`` and ``on_time_exact`` (a
line is printing 30 clocks from reset), a DELAY wait one clock short fails ``delay_exact``,
and the release of bank NEXT instead of the printing bank fails ``queue_kept``. Each of
three faults that break ``done_once``'s own property (checked without the ``hb_*``
invariants: each fails ``p_done_once``) fails the task with them, on an ``hb_*`` invariant:
the release of bank NEXT, a line end that releases no bank, and a printing-bank register
not loaded at an arm.

The twins, ``tests/drum/checkers/pdrum_formal_twins.sv`` bound by
``pdrum_formal_twins_bind.sv``, state every property again as a concurrent assertion
(``|->``, ``|=>``, ``$past``, ``$fell``; none uses ``or``, ``within`` or ``[->N]``), with
the same history registers, at every COLUMNS of ``make test-drum``; they also assert the
classic-master assumption on the bench's bus model. ``make test-drum`` with them: 99 PASS,
0 FAIL.

Mutants
~~~~~~~

``make mutants-drum`` (part of ``make mutants``) applies each of the 30 deliberate one-line
faults of ``tests/drum/mutants.tsv`` to a copy of the tree, builds the named test binary
there and runs the one test named for it, after a run of every named test on the unmutated
copy. The lines were drawn once with ``shuf`` (seed ``pdrum-mutants-strata``; the table's
header has the commands) from ``run_mutants.py --block drum --candidates``: 426 control and
88 datapath statement lines of the block's files and of the common glitch filter and
Wishbone front end. The line buffer's bank roles, NEXT and printing-bank updates and its
bad-entry check, and the scheduler's select line, are control; the entry and colour store,
its read port and the scheduler's position compare, counts and room are datapath. Quotas
(``--quotas``), one fault per unit with lines of the class and the rest by size:

============= =======================================================================
class         units and faults
============= =======================================================================
control (15)  regs 4, lbuf 2, pulse_timer 2, seq 2, track 2, glitch_filter 1, sched 1,
              wb_front 1
datapath (15) regs 7, lbuf 4, sched 2, wb_front 2
============= =======================================================================

One run of ``make mutants-drum`` on this revision: ``PASS mutants.drum killed=26/30
waived=2 equivalent=2``, in 3 min 43 s (three mutants at a time on a shared machine; an
earlier run of the same faults and tests took 15 min 53 s under more load). Of the 26
killed, 24 by a test's comparison with the model or the chapter and 2 by a bound checker.
One fault, FILTER's TP_WIDTH read back from RP_WIDTH's register, survived every test of the
COLUMNS = 16 binary, as they write both widths alike; ``filter_fields``
(``tests/drum/test_mutant_kills.cpp``) writes them apart and kills it.

* Equivalent, proved by eqy on the unit at COLUMNS = 1 and 24: ``drum03``, the line buffer's
  default for the only QUEUED bank, which is read only when exactly one bank is QUEUED and
  the loop has set it; ``drum07``, the default of the register unit's cause set, whose three
  bits are each assigned on the next lines.
* Waived, ``drum10``: the scheduler's pick flop reset to 1. The sequencer leaves every reset
  in STOPPED, so no pick opens in the first clock whatever the flop holds, and the next edge
  loads it from the timing event: no test can see it. eqy compares the scheduler alone
  with its flops matched by name, where the flop's reset value is part of the state, so it
  cannot prove it either.
* Waived, ``drum18``: the line buffer's read-port default (a column the loop does not
  match) taken from column 0. The register unit maps a bank word only for a column below
  COLUMNS, so the default never reaches ``wb_dat_o``; at the line buffer's own ports, which
  eqy compares, it shows for an index of COLUMNS or more, so the unit proof cannot hold.

Gate level
~~~~~~~~~~

``make gls-drum`` (outside CI, after ``make pnr-drum``; ``PNR_DRUM_DIR`` names another run)
runs Icarus on the run's synthesized netlist (``1_synth.v``, or ``1_2_yosys.v``) at the
COLUMNS of ``flow/drum/config.mk``, on the platform's RVT standard-cell models, with
``flow/drum/pdrum_gls_tb.sv``. Every flop starts at X. The test holds reset four clocks and
checks every hammer, ``motor_o``, ``color_o`` and ``feed_o`` 0 and every output known, then
every control output (``wb_ack_o``, ``wb_err_o``, ``irq_o`` and the drum outputs) known in
every clock to the end. It programs POSITIONS 4, filters of 1, DELAY 5, ON_TIME 3, MAX_SIMUL
4, FEED_TIME 10 and SPINUP_TIME 20, loads bank 0 red with every column but one at position
(3k + 1) mod 4, checks that START is refused (ERR, RUNNING 0) with the reset interval pair,
writes MIN_INTERVAL 34 and MAX_INTERVAL 46 (the chapter's pair for 40 clocks a mark, 10%
and 2 clocks), starts and queues the line, and from ARMED on turns a drum of one mark every
40 clocks with the reset mark on position 0's until the STOP. The expected clocks come
from this chapter: motor from QUEUE + 1, colour from QUEUE + SPINUP_TIME + 2 (ARMED); the
first reset pulse synchronizes with no timing pulse seen before it, the second closes that
revolution without ``rev_start``, the third starts the line; each column on from
c + N + 1 + DELAY for exactly ON_TIME clocks, the lowest four of a position in the line's
first revolution and the rest in its second, the no-print column never, LINE_REVS 2,
colour to X and feed X + 1 .. X + FEED_TIME with X = max(X0, E + MIN_INTERVAL),
LINE_DONE and ``irq_o``; then STOP, and every drum output 0 the clock after its ACK. It
prints ``PASS gls-drum`` or ``FAIL gls-drum: ...``.

``make gls-drum`` on the synthesized netlist (``1_2_yosys.v``, COLUMNS = 24, 11,012 cells)
of the ``make pnr-drum`` run below, this revision's RTL: PASS (reset_known, registers,
start_refused, line, stop, control_known), 23 columns struck in 2 revolutions, the last
hammer off in clock 832 and the line end in clock 858 (E + MIN_INTERVAL). Before that run
the testbench was run in Icarus 13 on a Yosys generic netlist of the same RTL (``read_slang``,
``synth -flatten``, ``write_verilog``; no standard cells), with the same figures; the
previous revision's testbench fails on that netlist (motor, colour and every strike), and
this one fails on such a netlist of the previous RTL (START accepted with the reset pair).


Physical
--------

``make pnr-drum`` runs the stock OpenROAD flow scripts on ``flow/drum/config.mk`` and
``flow/drum/constraint.sdc`` in ``build/pnr-drum``; it is not one of the per-landing checks,
and it passes only on the figures it reads from the finished run (setup and hold slack,
router DRC count, unrouted nets), not on the flow's exit status.
The layout is made at COLUMNS = 24 (``PDRUM_COLUMNS``), the widest pick, cap and busy
count; standard cells only, on a square core at 40% utilisation. One clock, ``clk_i``, at
2500 ps; setup at the slow corner (WC: SS, NLDM, RVT), hold at the fast corner (BC: FF).
Every port but the clock has a latest arrival (``-max``) of 500 ps, a fifth of the period,
and an earliest arrival (``-min``) of 0 ps at the inputs, as the partner's flop in the same
clock may change right after the edge, and of -30 ps at the outputs, which must hold 30 ps
past the edge for the receiving flop's hold (the platform's DFFHQNx1 needs up to about 30 ps
at the fast corner). ``tp_i`` and ``rp_i`` are asynchronous, but each one's only load is its
first synchronizer flop, so they are timed like the other inputs rather than excepted.
There are no timing exceptions.

The pick keeps its depth off the pick clock: the position compare of every column runs a
clock early, on ``tp_pos``, and the pick clock has the busy count, the room under
MAX_SIMUL and a log2 COLUMNS prefix count of the matching columns. Behaviour is exactly
as in *Firing*.

The tracker keeps its 28-bit compares off the fault and stall paths: three flops hold, in
every clock, whether gap + 1 is below MIN_INTERVAL, at least MAX_INTERVAL and equal to
STALL_TIME. Each loads at the edge before from a compare of gap + 2 (or of the setting alone
after a ``tp`` or with the motor off), so ``stall``, the QUEUE refusal and the fault kind
are a few gates on flops. Behaviour is exactly as in *Position tracker*: the settings never
change while the motor is on or in the clock before it starts.

One run of ``make pnr-drum`` on this revision's RTL, under the port ``-min`` delays above,
to the end; its verdict: ``pnr-drum: setup WC +784.7 ps, hold BC +19.8 ps, DRC 0, unrouted
nets 0 of 10696, cells 11012 synthesized, 11371 laid out``, ``PASS pnr-drum``. The slacks
are the worst over both corners. From its reports and logs:

=============================== ==========================================================
figure                          result
=============================== ==========================================================
setup                           worst slack +784.7 ps (WC), TNS 0, minimum period
                                1715.3 ps; worst path: a timer's state through the busy
                                count, the cap and the pick to another timer's counter
                                (``u_sched.g_timer[15]`` to ``g_timer[9].count_q``)
hold                            worst slack +19.8 ps (BC), TNS 0; worst path from the port
                                ``wb_adr_i[11]`` (0 ps earliest arrival) to an ATTR flop
                                (``u_lbuf.bank.red[1]``); 386 hold buffers inserted at the
                                clock tree stage
router DRC violations           0 after the last of 6 iterations; no antenna violation
cells                           11,012 after synthesis; 11,371 laid out (taps and buffers
                                included, fill cells not; 1,281 flops), 1,476 um2 on a
                                4,099 um2 die, 41% of the core
slew, capacitance, fanout       no violation
=============================== ==========================================================

The 1.0 release's run, before the port ``-min`` delays and the line-end and START rules,
gave +801.8 ps, +45.6 ps and 10,958 cells; the revision before the interval checks +836 ps,
+46 ps and 10,475 cells. This run's synthesized netlist passes ``make gls-drum`` (*Gate
level* under *Verification*).
