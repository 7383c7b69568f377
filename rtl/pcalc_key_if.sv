// pcalc_key_if: the keypad's key register, read by the sequencer (key-available condition),
// taken by the execute unit (KEY operation) and shown to the host in the CSR.
interface pcalc_key_if;
  import pcalc_pkg::*;

  logic               avail;
  logic [DIGIT_W-1:0] code;
  logic               overrun;
  logic               take;
  logic               overrun_clear;

  // verilog_format: off  // one modport port per line
  modport keypad(
      output avail,
      output code,
      output overrun,
      input take,
      input overrun_clear
  );

  modport seq(input avail);

  modport exec(
      input code,
      output take
  );

  modport host(
      input avail,
      input code,
      input overrun,
      output overrun_clear
  );

  modport monitor(
      input avail,
      input code,
      input overrun,
      input take,
      input overrun_clear
  );
  // verilog_format: on
endinterface
