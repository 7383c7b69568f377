// pcalc_ctrl_if: run control and status between the host slave and the sequencer.
// Command strobes are high for one clock and act at the edge the host write is accepted.
interface pcalc_ctrl_if;
  import pcalc_pkg::*;

  logic               start;
  logic [   PC_W-1:0] entry;
  logic               cont;
  logic               step;
  logic               stop;
  logic [CAUSE_W-1:0] cause_clear;
  logic               running;
  logic [   PC_W-1:0] pc;
  logic [CAUSE_W-1:0] cause;
  logic               flag_c;
  logic               flag_z;
  logic               flag_n;

  modport host(
      output start,
      output entry,
      output cont,
      output step,
      output stop,
      output cause_clear,
      input running,
      input pc,
      input cause,
      input flag_c,
      input flag_z,
      input flag_n
  );

  modport seq(
      input start,
      input entry,
      input cont,
      input step,
      input stop,
      input cause_clear,
      output running,
      output pc,
      output cause,
      output flag_c,
      output flag_z,
      output flag_n
  );

  modport monitor(
      input start,
      input entry,
      input cont,
      input step,
      input stop,
      input cause_clear,
      input running,
      input pc,
      input cause,
      input flag_c,
      input flag_z,
      input flag_n
  );
endinterface
