// pdrum_track: drum position tracker. It numbers the filtered timing pulses from the reset
// pulse, starts a revolution only at a reset pulse that closes a counted one, finds the SYNC
// faults (pulse count at the reset pulse, a pulse past the last position, intervals against
// MIN_INTERVAL and MAX_INTERVAL), flags the short window and times the gap for the interval
// checks and the stall. It clears itself while the motor is off.
module pdrum_track
  import pdrum_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_i,
          pdrum_sensor_if.track tp,
          pdrum_sensor_if.track rp,
          pdrum_cfg_if.track    cfg,
          pdrum_track_if.track  track
);

  // The gap counter never passes STALL_TIME - 1: the stall stops the motor, which clears it.
  localparam int GAP_W = LONG_TIME_W;
  localparam logic [TP_COUNT_W-1:0] COUNT_ZERO = '0;
  localparam logic [GAP_W-1:0] GAP_ZERO = '0;
  localparam logic [POS_W-1:0] POS_ZERO = '0;
  localparam logic [GAP_W:0] GAP_STEP_TWO = (GAP_W + 1)'(2);
  localparam logic [INTERVAL_W-1:0] INTERVAL_ONE = INTERVAL_W'(1);
  localparam logic [LONG_TIME_W-1:0] STALL_ONE = LONG_TIME_W'(1);

  logic [TP_COUNT_W-1:0] count_q;
  logic [     GAP_W-1:0] gap_q;
  logic [     GAP_W-1:0] gap_plus_one;
  logic [       GAP_W:0] gap_plus_two;
  logic                  synced_q;
  logic                  seen_q;
  // The revolution begun at the last reset pulse is interval-checked throughout: that pulse
  // came at speed with a timing pulse seen before it, so every interval up to the next reset
  // pulse is checked, and a count of POSITIONS at that pulse cannot hide a wrong number.
  logic                  rev_checked_q;
  logic                  full_count;
  logic                  checking;

  assign gap_plus_one = gap_q + 1'b1;
  assign gap_plus_two = {1'b0, gap_q} + GAP_STEP_TWO;
  // The count reaches POSITIONS at the last timing pulse of a revolution, never beyond.
  assign full_count   = count_q == cfg.positions;

  // Interval and stall compares, registered: each flop says what its compare of gap + 1
  // against the setting gives in this clock, loaded at the edge before from the gap that
  // this clock will have (0 after a timing pulse or with the motor off, else gap + 1). The
  // settings never change while the motor is on or at the edge that starts it, so the flops
  // always match the compare, and no 28-bit compare is on the path of stall or of a fault.
  logic short_q;  // gap + 1 < MIN_INTERVAL: a timing pulse now ends a short interval
  logic long_q;  // gap + 1 >= MAX_INTERVAL: MAX_INTERVAL clocks without a pulse end now
  logic stall_due_q;  // gap + 1 == STALL_TIME: STALL_TIME clocks without a pulse end now
  logic gap_restart;
  logic short_next;
  logic long_next;
  logic stall_due_next;

  assign gap_restart = ~track.motor_on | tp.rise;

  always_comb begin
    if (gap_restart) begin
      short_next     = cfg.min_interval > INTERVAL_ONE;
      long_next      = cfg.max_interval <= INTERVAL_ONE;
      stall_due_next = cfg.stall_time == STALL_ONE;
    end else begin
      short_next     = gap_plus_two < {1'b0, cfg.min_interval};
      long_next      = gap_plus_two >= {1'b0, cfg.max_interval};
      stall_due_next = gap_plus_two == {1'b0, cfg.stall_time};
    end
  end

  // STALL_TIME clocks without a timing pulse end with this clock.
  assign track.stall = track.motor_on & ~tp.rise & stall_due_q;
  // A timing pulse in this clock would be SHORT: the last one could still prove to be extra.
  assign track.short_window = short_q;
  assign track.synced = synced_q;
  assign track.tp_count = count_q;

  // SYNC faults of this clock, the lowest kind first. The interval checks run only on a
  // synchronized drum at speed that has given a timing pulse since the motor started.
  sync_fault_e kind;

  assign checking = synced_q & track.at_speed & seen_q;

  always_comb begin
    if (rp.rise && synced_q && !full_count) begin
      // A revolution short of pulses: one was lost or the reset pulse came early.
      kind = SYNC_FAULT_COUNT;
    end else if (tp.rise && !rp.rise && full_count) begin
      // One timing pulse more than the drum has: an extra pulse or a missed reset pulse.
      kind = SYNC_FAULT_EXTRA;
    end else if (checking && tp.rise && short_q) begin
      kind = SYNC_FAULT_SHORT;
    end else if (checking && !tp.rise && !stall_due_q && long_q) begin
      // The stall wins when both end in this clock; it stops the drum and clears the tracker.
      kind = SYNC_FAULT_LONG;
    end else begin
      kind = SYNC_FAULT_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      count_q         <= COUNT_ZERO;
      gap_q           <= GAP_ZERO;
      synced_q        <= 1'b0;
      seen_q          <= 1'b0;
      rev_checked_q   <= 1'b0;
      short_q         <= 1'b0;
      long_q          <= 1'b0;
      stall_due_q     <= 1'b0;
      track.tp_event  <= 1'b0;
      track.tp_pos    <= POS_ZERO;
      track.rev_start <= 1'b0;
      track.sync_err  <= 1'b0;
      track.sync_kind <= SYNC_FAULT_NONE;
    end else begin
      // The motor is off in the clock after a reset, which loads the compare flops.
      short_q         <= short_next;
      long_q          <= long_next;
      stall_due_q     <= stall_due_next;
      track.tp_event  <= 1'b0;
      track.rev_start <= 1'b0;
      track.sync_err  <= 1'b0;
      track.sync_kind <= SYNC_FAULT_NONE;
      if (!track.motor_on) begin
        count_q       <= COUNT_ZERO;
        gap_q         <= GAP_ZERO;
        synced_q      <= 1'b0;
        seen_q        <= 1'b0;
        rev_checked_q <= 1'b0;
      end else begin
        gap_q  <= tp.rise ? GAP_ZERO : gap_plus_one;
        seen_q <= seen_q | tp.rise;
        if (kind != SYNC_FAULT_NONE) begin
          // The fault clock's pulses are ignored; the next reset pulse resynchronizes.
          track.sync_err  <= 1'b1;
          track.sync_kind <= kind;
          synced_q        <= 1'b0;
          count_q         <= COUNT_ZERO;
        end else if (rp.rise) begin
          // Only a reset pulse that closes a counted, interval-checked revolution starts one:
          // the pulse that synchronizes may be spurious, and only the next one's count, with
          // every interval between them checked, shows that it was not.
          synced_q        <= 1'b1;
          rev_checked_q   <= track.at_speed & seen_q;
          track.rev_start <= synced_q & rev_checked_q;
          count_q         <= TP_COUNT_W'(tp.rise);
          if (tp.rise) begin
            track.tp_event <= 1'b1;
            track.tp_pos   <= POS_ZERO;
          end
        end else if (tp.rise) begin
          count_q <= count_q + 1'b1;
          if (synced_q) begin
            track.tp_event <= 1'b1;
            track.tp_pos   <= count_q[POS_W-1:0];
          end
        end
      end
    end
  end

endmodule
