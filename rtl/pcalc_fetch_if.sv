// pcalc_fetch_if: sequencer fetch port of the program store. The word addressed at an
// enabled edge is on instr during the following clock (synchronous one-port RAM).
interface pcalc_fetch_if;
  import pcalc_pkg::*;

  logic               en;
  logic [   PC_W-1:0] addr;
  logic [INSTR_W-1:0] instr;

  // verilog_format: off  // one modport port per line
  modport seq(
      output en,
      output addr,
      input instr
  );

  modport store(
      input en,
      input addr,
      output instr
  );

  modport monitor(
      input en,
      input addr,
      input instr
  );
  // verilog_format: on
endinterface
