// pdrum_track: drum position tracker. It numbers the filtered timing pulses from the reset
// pulse, checks the pulse count at every reset pulse of a synchronized revolution, and times
// the gap since the last timing pulse for the stall check. It clears itself while the motor
// is off.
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

  localparam logic [TP_COUNT_W-1:0] COUNT_ZERO = '0;
  localparam logic [LONG_TIME_W-1:0] GAP_ZERO = '0;
  localparam logic [POS_W-1:0] POS_ZERO = '0;

  logic [ TP_COUNT_W-1:0] count_q;
  logic [LONG_TIME_W-1:0] gap_q;
  logic [LONG_TIME_W-1:0] gap_plus_one;
  logic                   synced_q;
  logic                   full_count;

  assign gap_plus_one = gap_q + 1'b1;
  // The count reaches POSITIONS at the last timing pulse of a revolution, never beyond.
  assign full_count = count_q == cfg.positions;

  // STALL_TIME clocks without a timing pulse end with this clock.
  assign track.stall = track.motor_on & ~tp.rise & (gap_plus_one == cfg.stall_time);
  assign track.synced = synced_q;
  assign track.tp_count = count_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      count_q         <= COUNT_ZERO;
      gap_q           <= GAP_ZERO;
      synced_q        <= 1'b0;
      track.tp_event  <= 1'b0;
      track.tp_pos    <= POS_ZERO;
      track.rev_start <= 1'b0;
      track.sync_err  <= 1'b0;
    end else begin
      track.tp_event  <= 1'b0;
      track.rev_start <= 1'b0;
      track.sync_err  <= 1'b0;
      if (!track.motor_on) begin
        count_q  <= COUNT_ZERO;
        gap_q    <= GAP_ZERO;
        synced_q <= 1'b0;
      end else begin
        gap_q <= tp.rise ? GAP_ZERO : gap_plus_one;
        if (rp.rise && synced_q && !full_count) begin
          // A short count at the reset pulse: the drum slipped or a pulse was lost.
          track.sync_err <= 1'b1;
          synced_q       <= 1'b0;
          count_q        <= COUNT_ZERO;
        end else if (rp.rise) begin
          synced_q        <= 1'b1;
          track.rev_start <= 1'b1;
          count_q         <= TP_COUNT_W'(tp.rise);
          if (tp.rise) begin
            track.tp_event <= 1'b1;
            track.tp_pos   <= POS_ZERO;
          end
        end else if (tp.rise && full_count) begin
          // One timing pulse more than the drum has: the reset pulse was missed.
          track.sync_err <= 1'b1;
          synced_q       <= 1'b0;
          count_q        <= COUNT_ZERO;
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
