// pkam_scrub_if: the scrubber's interval from the register unit, its turn at the storage from
// the controller (grant: entry idx is read and, if need be, corrected at the edge that ends
// the clock) and the verdicts of its scrubs back to the register unit's counters and causes.
interface pkam_scrub_if;
  import pkam_pkg::*;

  logic [SCRUB_INTERVAL_W-1:0] interval;
  logic                        restart;
  logic                        run;
  logic                        grant;
  logic                        due;
  logic [     ENTRY_IDX_W-1:0] idx;
  logic                        corr;
  logic                        uncorr;

  // verilog_format: off  // one modport port per line
  modport regs(
      output interval,
      output restart,
      input idx,
      input corr,
      input uncorr
  );

  modport scrub(
      input interval,
      input restart,
      input run,
      input grant,
      output due,
      output idx,
      output corr,
      output uncorr
  );

  modport ctrl(
      output run,
      output grant,
      input due,
      input idx
  );

  modport monitor(
      input interval,
      input restart,
      input run,
      input grant,
      input due,
      input idx,
      input corr,
      input uncorr
  );
  // verilog_format: on
endinterface
