// pdrum_seq_if: line control from the sequencer to the hammer scheduler and the register unit,
// and the scheduler's idle flag back. line_start, line_abort and line_done are one-clock strobes
// that act at the edge ending their clock.
interface pdrum_seq_if;
  import pdrum_pkg::*;

  seq_state_e                   state;
  logic                         printing;
  logic                         line_start;
  logic                         line_abort;
  logic                         line_done;
  logic       [LINE_REVS_W-1:0] line_revs;
  logic                         idle;

  // verilog_format: off  // one modport port per line
  modport seq(
      output state,
      output printing,
      output line_start,
      output line_abort,
      output line_done,
      output line_revs,
      input idle
  );

  modport sched(
      input printing,
      input line_start,
      input line_abort,
      output idle
  );

  modport regs(
      input state,
      input line_done,
      input line_revs
  );

  modport monitor(
      input state,
      input printing,
      input line_start,
      input line_abort,
      input line_done,
      input line_revs,
      input idle
  );
  // verilog_format: on
endinterface
