Units and interfaces
====================

One module per file under ``rtl/``; ``rtl/files.f`` lists them in compile order. Units
talk through the interfaces below (``rtl/pcalc_*_if.sv``); the top level ``pundit_calc``
has flat ports only. The package ``pcalc_pkg`` holds every encoding and field position.

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - interface
     - modports
     - carries
   * - pcalc_ctrl_if
     - host, seq, monitor
     - START/CONTINUE/STEP/STOP strobes, entry address, W1C cause clears; RUNNING, PC, causes, flags
   * - pcalc_fetch_if
     - seq, store, monitor
     - fetch enable and address, instruction word
   * - pcalc_pstore_host_if
     - host, store, monitor
     - host read/write of one program word
   * - pcalc_rf_host_if
     - host, regfile, monitor
     - host read/write of one register half-word
   * - pcalc_rf_if
     - exec, regfile, monitor
     - two read ports (D) and two write ports (X)
   * - pcalc_issue_if
     - seq, exec, monitor
     - D-stage operand indices and checks, issue strobe and decoded fields, flags as seen, committed flags
   * - pcalc_key_if
     - keypad, seq, exec, host, monitor
     - key register: available, code, overrun; take (KEY operation), overrun clear (host)
   * - pcalc_disp_if
     - exec, display, monitor
     - display register write
   * - pcalc_tick_if
     - source, sink
     - the scan tick

Unit ports
----------

All units take ``clk_i`` and, where they hold control state, ``rst_i``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - unit
     - ports besides clk_i, rst_i
   * - pcalc_wb_slave
     - the ``wb_*`` signals as at the top, ``irq_o``; ``pcalc_ctrl_if.host``, ``pcalc_pstore_host_if.host``, ``pcalc_rf_host_if.host``, ``pcalc_key_if.host``
   * - pcalc_pstore
     - ``pcalc_fetch_if.store``, ``pcalc_pstore_host_if.store`` (no reset)
   * - pcalc_useq
     - parameter DIGITS (the LC_DIGITS value); ``pcalc_ctrl_if.seq``, ``pcalc_fetch_if.seq``, ``pcalc_issue_if.seq``, ``pcalc_key_if.seq``
   * - pcalc_exec
     - ``pcalc_issue_if.exec``, ``pcalc_rf_if.exec``, ``pcalc_key_if.exec``, ``pcalc_disp_if.exec``
   * - pcalc_regfile
     - ``pcalc_rf_if.regfile``, ``pcalc_rf_host_if.regfile`` (no reset)
   * - pcalc_alu
     - flat, combinational; see the arithmetic unit section
   * - pcalc_scan_tick
     - parameter SCAN_DIV; ``pcalc_tick_if.source tick_out``
   * - pcalc_keypad
     - ``pcalc_tick_if.sink tick_in``, ``kp_row_o``, ``kp_col_i``, ``key_valid_o``, ``key_code_o``, ``pcalc_key_if.keypad key``
   * - pcalc_display
     - ``pcalc_tick_if.sink tick_in``, ``pcalc_disp_if.display disp``, ``disp_seg_o``, ``disp_com_o``
   * - pcalc_sync2
     - parameters WIDTH, RESET_VALUE; ``d_i``, ``q_o``

The program store's RAM is one-port: while the sequencer runs it owns the port; while it is
halted the host does. The Wishbone slave refuses program-store accesses while running, so
the two never meet; a bound checker asserts it.
