// pdrum_track_if: drum position events from the tracker, one clock after the filtered sensor
// edges, and the motor and speed state it needs from the sequencer. tp_event, tp_pos,
// rev_start, sync_err, sync_kind and short_window are flops; stall is combinational, high in
// the clock that ends a stall.
interface pdrum_track_if;
  import pdrum_pkg::*;

  logic                         motor_on;
  logic                         at_speed;
  logic                         tp_event;
  logic        [     POS_W-1:0] tp_pos;
  logic                         rev_start;
  logic                         short_window;
  logic                         sync_err;
  sync_fault_e                  sync_kind;
  logic                         stall;
  logic                         synced;
  logic        [TP_COUNT_W-1:0] tp_count;

  // verilog_format: off  // one modport port per line
  modport track(
      input motor_on,
      input at_speed,
      output tp_event,
      output tp_pos,
      output rev_start,
      output short_window,
      output sync_err,
      output sync_kind,
      output stall,
      output synced,
      output tp_count
  );

  modport seq(
      output motor_on,
      output at_speed,
      input rev_start,
      input short_window,
      input sync_err,
      input stall
  );

  modport sched(
      input tp_event,
      input tp_pos
  );

  modport regs(
      input sync_err,
      input sync_kind,
      input stall,
      input synced,
      input tp_count
  );

  modport monitor(
      input motor_on,
      input at_speed,
      input tp_event,
      input tp_pos,
      input rev_start,
      input short_window,
      input sync_err,
      input sync_kind,
      input stall,
      input synced,
      input tp_count
  );
  // verilog_format: on
endinterface
