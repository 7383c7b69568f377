// pcalc_key_if: the keypad's key register, read by the sequencer (key-available condition),
// taken by the execute unit (KEY operation), shown to the host in the CSR and emptied by the
// host's START (discard, high in START's accepting clock).
interface pcalc_key_if;
  import pcalc_pkg::*;

  logic               avail;
  logic [DIGIT_W-1:0] code;
  logic               overrun;
  logic               take;
  logic               overrun_clear;
  logic               discard;

  // verilog_format: off  // one modport port per line
  modport keypad(
      output avail,
      output code,
      output overrun,
      input take,
      input overrun_clear,
      input discard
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
      output overrun_clear,
      output discard
  );

  modport monitor(
      input avail,
      input code,
      input overrun,
      input take,
      input overrun_clear,
      input discard
  );
  // verilog_format: on
endinterface
