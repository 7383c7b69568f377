// pdrum_unit_checker: invariants between pundit_drum's units: tracker events, rev_start only
// at a reset pulse closing a counted, checked revolution, short_window from the gap counter,
// a line ending exactly when the scheduler is idle with short_window low, RUNNING only with a
// complete interval pair, bank roles against the state, no write or QUEUE to a busy bank, no
// QUEUE at a flush, valid SYNC kinds, no LINE_DONE with a fault, the cut-off line re-armed.
module pdrum_unit_checker (
    input logic                   clk_i,
    input logic                   rst_i,
          pdrum_cfg_if.monitor    cfg,
          pdrum_sensor_if.monitor tp_sensor,
          pdrum_sensor_if.monitor rp_sensor,
          pdrum_track_if.monitor  track,
          pdrum_seq_if.monitor    seq,
          pdrum_bank_if.monitor   bank,
          pdrum_line_if.monitor   line
);
  import pdrum_pkg::*;

  localparam int GAP_W = 32;

  logic             holding;
  logic             printing_bank;
  logic             both_printing;
  logic [GAP_W-1:0] gap;
  logic [GAP_W-1:0] gap_next;
  logic             pair_ok;
  logic             seen;
  logic             seen_q;
  logic             at_speed_q;
  logic             rp_q;
  logic             began_checked;

  assign holding = seq.state == SEQ_ARMED || seq.state == SEQ_PRINT;
  assign printing_bank = bank.state[0] == BANK_PRINTING || bank.state[1] == BANK_PRINTING;
  assign both_printing = bank.state[0] == BANK_PRINTING && bank.state[1] == BANK_PRINTING;
  // The chapter's gap counter: clocks since the last filtered timing edge, cleared at every
  // edge that ends a clock with the motor off; short_window = gap + 1 < MIN_INTERVAL.
  assign gap_next = gap + 1'b1;
  // START's rule: MAX_INTERVAL < 2 * MIN_INTERVAL, the doubled value one bit wider.
  assign pair_ok = {1'b0, cfg.max_interval} < {cfg.min_interval, 1'b0};

  always_ff @(posedge clk_i) begin
    if (rst_i || !track.motor_on) begin
      gap  <= '0;
      seen <= 1'b0;
    end else begin
      gap  <= tp_sensor.rise ? '0 : gap_next;
      seen <= seen || tp_sensor.rise;
    end
  end

  // The chapter's checked: a reset pulse the tracker takes (synchronized in the clock after
  // it) begins a revolution whose every interval is checked if it came at speed with a timing
  // pulse seen before its clock.
  always_ff @(posedge clk_i) begin
    seen_q     <= seen;
    at_speed_q <= track.at_speed;
    rp_q       <= rp_sensor.rise;
    if (rst_i || !track.motor_on) begin
      began_checked <= 1'b0;
    end else if (rp_q && track.synced) begin
      began_checked <= at_speed_q && seen_q;
    end
  end

  // A reset pulse gives rev_start only if the tracker was synchronized and had counted
  // POSITIONS pulses: never the reset pulse that synchronizes it.
  a_rev_start_closes_counted_rev :
  assert property (@(posedge clk_i) disable iff (rst_i) track.rev_start |-> $past(
      rp_sensor.rise
  ) && $past(
      track.synced
  ) && $past(
      track.tp_count
  ) == $past(
      cfg.positions
  ));

  a_rev_start_closes_checked_rev :
  assert property (@(posedge clk_i) disable iff (rst_i) track.rev_start |-> began_checked);

  a_short_window_rule :
  assert property (@(posedge clk_i) disable iff (rst_i)
      track.motor_on |-> track.short_window == (gap_next < GAP_W'(cfg.min_interval)));

  a_no_line_done_in_short_window :
  assert property (@(posedge clk_i) disable iff (rst_i)
      seq.line_done |-> seq.idle && !track.short_window);

  // And the line does end there, unless a SYNC fault or a stop comes first.
  a_line_ends_when_window_closes :
  assert property (@(posedge clk_i) disable iff (rst_i)
      seq.state == SEQ_PRINT && seq.idle && !track.short_window && !track.sync_err && cfg.run
      && !track.stall |-> seq.line_done);

  a_run_needs_interval_pair :
  assert property (@(posedge clk_i) disable iff (rst_i) cfg.run |-> pair_ok);

  a_events_combine_only_tp_with_rev :
  assert property (@(posedge clk_i) disable iff (rst_i)
      !(track.sync_err && (track.tp_event || track.rev_start)));

  a_printing_bank_while_armed_or_print :
  assert property (@(posedge clk_i) disable iff (rst_i) printing_bank == holding);

  a_never_both_printing :
  assert property (@(posedge clk_i) disable iff (rst_i) !both_printing);

  a_entry_write_to_free_bank :
  assert property (@(posedge clk_i) disable iff (rst_i)
      bank.entry_we |-> bank.state[bank.bank] == BANK_FREE);

  a_attr_write_to_free_bank :
  assert property (@(posedge clk_i) disable iff (rst_i)
      bank.attr_we |-> bank.state[bank.bank] == BANK_FREE);

  a_queue_of_free_bank :
  assert property (@(posedge clk_i) disable iff (rst_i)
      bank.queue_we |-> bank.state[bank.bank] == BANK_FREE);

  a_line_start_in_armed :
  assert property (@(posedge clk_i) disable iff (rst_i) seq.line_start |-> seq.state == SEQ_ARMED);

  a_line_done_in_print :
  assert property (@(posedge clk_i) disable iff (rst_i) seq.line_done |-> seq.state == SEQ_PRINT);

  a_no_queue_at_flush :
  assert property (@(posedge clk_i) disable iff (rst_i) !(bank.queue_we && line.flush));

  a_no_done_on_sync :
  assert property (@(posedge clk_i) disable iff (rst_i) !(seq.line_done && track.sync_err));

  a_sync_kind_valid :
  assert property (@(posedge clk_i) disable iff (rst_i)
      track.sync_err ? track.sync_kind inside {SYNC_FAULT_COUNT, SYNC_FAULT_EXTRA,
      SYNC_FAULT_SHORT, SYNC_FAULT_LONG} : track.sync_kind == SYNC_FAULT_NONE);

  // A line cut off by a SYNC fault keeps its bank and goes back to ARMED; only a stop wins.
  a_cut_line_rearmed :
  assert property (@(posedge clk_i) disable iff (rst_i)
      track.sync_err && seq.state == SEQ_PRINT |=> seq.state == SEQ_ARMED
      || seq.state == SEQ_STOPPED);

  a_cut_keeps_bank :
  assert property (@(posedge clk_i) disable iff (rst_i)
      track.sync_err && seq.state == SEQ_PRINT |-> !line.release_line);

  a_line_abort_in_print :
  assert property (@(posedge clk_i) disable iff (rst_i) seq.line_abort |-> seq.state == SEQ_PRINT);

endmodule
