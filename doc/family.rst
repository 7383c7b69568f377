Companion blocks: shared conventions and cells
==============================================

The companion blocks of the family (``pundit_vfd``, ``pundit_drum``, ``pundit_norm``,
``pundit_kam``) each stand alone: own top with flat ports, own file list under
``rtl/<block>/``, own chapter, tests and flow settings. They share the conventions below
and a few cells, which live once, in ``rtl/common/`` or where pundit_calc has them; no
block instantiates another block's units.

Conventions
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - topic
     - convention
   * - clock and reset
     - one clock ``clk_i`` (400 MHz on ASAP7, slow corner); one synchronous active-high
       reset ``rst_i`` (the keep-alive memory adds its power-on reset)
   * - outputs
     - every top-level output comes from a flop
   * - structure
     - units joined by interfaces with modports; flat ports at the top; one module per
       file; RAMs and synchronizers behind wrappers; assertions in bound checkers
   * - asynchronous inputs
     - only through the two-flop synchronizer wrapper (``pcalc_sync2``), then a glitch
       filter where the block's chapter says so
   * - host port
     - 32-bit Wishbone B4 classic slave through ``pcom_wb_front`` (below)
   * - interrupt
     - ``irq_o``, a level from a flop: the OR over causes of (cause AND enable), loaded at
       every edge from the cause and enable flops as they were before that edge, so it
       follows them by one clock
   * - causes
     - sticky, one bit each, cleared by writing one; a cause that sets at the same edge
       as its clear stays set, so no event is lost
   * - timing
     - every timing figure is exact to the clock and measured by the block's tests

Host port rules
---------------

* Word address ``wb_adr_i[11:2]`` within a 4 KiB window; ``wb_dat_i``, ``wb_dat_o``
  32 bits; ``wb_sel_i[3:0]``.
* A strobe is accepted at the first edge at which ``wb_cyc_i & wb_stb_i`` is high and no
  response is on the bus. ACK or ERR is registered and high for exactly one clock after
  the accepting edge (one wait state); none without CYC and STB. A strobe still high after
  its response is the next transfer: block cycles run at one transfer per two clocks.
* The transfer's effect (a write, a command, a write-one-to-clear) happens at the
  accepting edge. ERR has no side effect at all.
* ERR answers any access to an unmapped address and every access the block's chapter
  lists as refused. An ERR or a write loads ``wb_dat_o`` with 0.
* Cycle abort, the same rule as pundit_calc's host interface:

     ``wb_ack_o`` and ``wb_err_o`` are never high in a clock that follows an edge at
     which ``wb_cyc_i`` was low.

  Every response of ``pcom_wb_front`` is one wait state, so the rule holds by
  construction: the response flop is set only at an accepting edge, which saw CYC high,
  and is clear again at the next edge. A master that drops CYC in the response clock
  ends the cycle; the transfer's effect happened at the accepting edge and stands.
* The master is a classic one: it holds CYC, STB, ADR, WE, SEL and DAT unchanged from the
  strobe until the response, so the front end does not capture the request.

pcom_wb_front
-------------

``rtl/common/pcom_wb_front.sv`` turns the bus into a one-clock request to the block's
register unit through ``pcom_reg_if`` (``rtl/common/pcom_reg_if.sv``) and registers the
answer. It has no parameters and holds only ``wb_ack_o``, ``wb_err_o`` and ``wb_dat_o``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - port
     - dir
     - meaning
   * - clk_i, rst_i
     - in
     - clock, synchronous reset
   * - wb_adr_i[11:2], wb_sel_i[3:0], wb_cyc_i, wb_stb_i, wb_we_i, wb_dat_i[31:0]
     - in
     - the bus, as at the block's top
   * - wb_dat_o[31:0], wb_ack_o, wb_err_o
     - out
     - flops
   * - reg_port
     - \-
     - ``pcom_reg_if.front``

.. list-table:: pcom_reg_if
   :header-rows: 1
   :widths: 16 14 70

   * - signal
     - driver
     - meaning
   * - req
     - front
     - ``wb_cyc_i & wb_stb_i & ~wb_ack_o & ~wb_err_o``: the transfer is accepted at the
       edge that ends this clock
   * - adr[11:2], we, sel[3:0], wdata[31:0]
     - front
     - ``wb_adr_i``, ``wb_we_i``, ``wb_sel_i``, ``wb_dat_i``, passed through
   * - refuse
     - regs
     - answer ERR; combinational from the request and the unit's state in this clock
   * - rdata[31:0]
     - regs
     - read data for a read that is not refused; combinational

Modports: ``front``, ``regs``, ``monitor`` (all inputs, for checkers). At the edge that
ends a clock with ``req`` high the front end loads ``wb_ack_o = ~refuse``,
``wb_err_o = refuse`` and ``wb_dat_o = rdata`` for a read that is not refused, 0
otherwise; at every other edge it clears ``wb_ack_o`` and ``wb_err_o`` and holds
``wb_dat_o``. Reset clears all three. The register unit makes its side effect at the
accepting edge only when ``req & ~refuse``; it ignores every other field while ``req`` is
low.

.. list-table:: two back-to-back transfers, then a dropped cycle
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - clock
     - n
     - n+1
     - n+2
     - n+3
     - n+4
   * - ``wb_cyc_i & wb_stb_i``
     - 1
     - 1
     - 1
     - 0
     - 0
   * - ``wb_adr_i``
     - A0
     - A0
     - A1
     - \-
     - \-
   * - ``req``
     - 1
     - 0
     - 1
     - 0
     - 0
   * - ``wb_ack_o`` or ``wb_err_o``
     - 0
     - 1 (A0)
     - 0
     - 1 (A1)
     - 0

A0 is accepted at the edge ending clock n, A1 at the edge ending clock n+2. The master
drops CYC in clock n+3; the response of A1 is still high in that clock and the master
ignores it, as the cycle-abort rule allows.

Each block's chapter gives its address map and its list of refused accesses; the
register unit computes ``refuse`` from them. A bound checker on ``pcom_reg_if.monitor``
and the bus asserts one response per accepted request and no response without one.

pcom_glitch_filter
------------------

``rtl/common/pcom_glitch_filter.sv`` follows ``pcalc_sync2`` on an input that must hold a
new level for a programmed number of clocks before it counts, as pundit_calc's keypad
debounce does in scan ticks. Parameter WIDTH_W (default 16); ports ``clk_i``, ``rst_i``,
``d_i`` (already synchronized), ``width_i`` (N, 0 acts as 1), and the flops ``level_o``
(filtered level, 0 after reset) and ``rise_o`` (high in the first clock of a filtered 1).
Its count restarts whenever the input equals the filtered level, so a pulse or a gap
shorter than N clocks gives no edge; the drum chapter gives its exact timing.
