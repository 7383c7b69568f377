// pcalc_disp_if: display register write from the execute unit (DSPS/DSPD); codes[3:0] is
// digit 0, the rightmost.
interface pcalc_disp_if;
  import pcalc_pkg::*;

  logic                           we;
  logic [DIGIT_W*DISP_DIGITS-1:0] codes;

  // verilog_format: off  // one modport port per line
  modport exec(
      output we,
      output codes
  );

  modport display(
      input we,
      input codes
  );

  modport monitor(
      input we,
      input codes
  );
  // verilog_format: on
endinterface
