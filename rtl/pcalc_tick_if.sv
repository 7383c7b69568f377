// pcalc_tick_if: the scan tick, high for one clock in every SCAN_DIV, shared by the keypad
// and display scanners.
interface pcalc_tick_if;
  logic tick;

  modport source(output tick);

  modport sink(input tick);
endinterface
