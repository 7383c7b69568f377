// pdrum_seq: line sequencer. It runs the motor, arms the next queued line with its ribbon
// colour, starts it at a revolution start, ends it once the scheduler is idle and no timing
// pulse could still prove the last one extra, and pulses the paper feed. A stop or a stall
// abandons the printing line; a SYNC fault cuts it off and re-arms it, to be struck again
// whole from the next revolution start.
module pdrum_seq
  import pdrum_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_i,
           pdrum_seq_if.seq   seq,
           pdrum_track_if.seq track,
           pdrum_line_if.seq  line,
           pdrum_cfg_if.seq   cfg,
    output logic              motor_o,
    output logic              color_o,
    output logic              feed_o
);

  localparam logic [IDLE_TIME_W-1:0] COUNT_ZERO = '0;
  localparam logic [LINE_REVS_W-1:0] REVS_ZERO = '0;
  localparam logic [LINE_REVS_W-1:0] REVS_FIRST = LINE_REVS_W'(1);

  seq_state_e                   state_q;
  seq_state_e                   state_next;
  logic       [IDLE_TIME_W-1:0] count_q;
  logic       [IDLE_TIME_W-1:0] count_next;
  logic       [IDLE_TIME_W-1:0] count_plus_one;
  logic       [LINE_REVS_W-1:0] revs_q;
  logic       [LINE_REVS_W-1:0] revs_next;
  logic                         stop;
  logic                         spinup_done;
  logic                         idle_done;
  logic                         feed_done;
  logic                         arm;
  logic                         release_line;
  logic                         line_start;
  logic                         line_done;
  logic                         print_red_next;

  assign count_plus_one = count_q + 1'b1;
  assign spinup_done = count_plus_one == IDLE_TIME_W'(cfg.spinup_time);
  assign idle_done = count_plus_one == cfg.idle_time;
  assign feed_done = count_plus_one == IDLE_TIME_W'(cfg.feed_time);

  // A stop (RUNNING cleared or a stall) takes every state but STOPPED to STOPPED before any
  // other rule.
  assign stop = (state_q != SEQ_STOPPED) & (~cfg.run | track.stall);

  always_comb begin
    state_next   = state_q;
    count_next   = count_q;
    revs_next    = revs_q;
    arm          = 1'b0;
    release_line = 1'b0;
    line_start   = 1'b0;
    line_done    = 1'b0;
    if (stop) begin
      state_next = SEQ_STOPPED;
    end else begin
      unique case (state_q)
        SEQ_STOPPED: begin
          if (cfg.run) begin
            state_next = SEQ_IDLE;
          end
        end
        SEQ_IDLE: begin
          if (line.pending) begin
            state_next = SEQ_SPINUP;
            count_next = COUNT_ZERO;
          end
        end
        SEQ_SPINUP: begin
          if (spinup_done) begin
            state_next = SEQ_READY;
            count_next = COUNT_ZERO;
          end else begin
            count_next = count_plus_one;
          end
        end
        SEQ_READY: begin
          if (line.pending) begin
            state_next = SEQ_ARMED;
            arm        = 1'b1;
          end else if (idle_done) begin
            state_next = SEQ_IDLE;
          end else begin
            count_next = count_plus_one;
          end
        end
        SEQ_ARMED: begin
          if (track.rev_start) begin
            state_next = SEQ_PRINT;
            line_start = 1'b1;
            revs_next  = REVS_FIRST;
          end
        end
        SEQ_PRINT: begin
          if (track.sync_err) begin
            // Cut off, even in the clock the scheduler goes idle: the bank stays PRINTING with
            // its colour and LINE_REVS holds until the line starts again at a revolution start.
            state_next = SEQ_ARMED;
          end else if (seq.idle && !track.short_window) begin
            // Every strike is over and a pulse now would no longer be SHORT, so no check can
            // show a pulse the line was struck from to be extra.
            state_next   = SEQ_FEED;
            count_next   = COUNT_ZERO;
            release_line = 1'b1;
            line_done    = 1'b1;
          end else if (track.rev_start && revs_q != LINE_REVS_MAX) begin
            revs_next = revs_q + 1'b1;
          end
        end
        SEQ_FEED: begin
          if (feed_done) begin
            state_next = SEQ_READY;
            count_next = COUNT_ZERO;
          end else begin
            count_next = count_plus_one;
          end
        end
        default: begin
          state_next = SEQ_STOPPED;
        end
      endcase
    end
  end

  // The printing bank changes only at an arm, so its colour after this edge is known now.
  assign print_red_next = arm ? line.next_red : line.print_red;

  // The drum outputs are flops loaded from the next state, so each equals its state decode
  // in every clock and all of them fall in the clock after a stop or a reset.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state_q <= SEQ_STOPPED;
      count_q <= COUNT_ZERO;
      revs_q  <= REVS_ZERO;
      motor_o <= 1'b0;
      color_o <= 1'b0;
      feed_o  <= 1'b0;
    end else begin
      state_q <= state_next;
      count_q <= count_next;
      revs_q  <= revs_next;
      motor_o <= state_next != SEQ_STOPPED && state_next != SEQ_IDLE;
      color_o <= (state_next == SEQ_ARMED || state_next == SEQ_PRINT) && print_red_next;
      feed_o  <= state_next == SEQ_FEED;
    end
  end

  assign seq.state = state_q;
  assign seq.printing = state_q == SEQ_PRINT;
  assign seq.line_start = line_start;
  assign seq.line_abort = (state_q == SEQ_PRINT) & (stop | track.sync_err);
  assign seq.line_done = line_done;
  assign seq.line_revs = revs_q;
  assign track.motor_on = motor_o;
  // SPINUP_TIME has passed: the drum is up to speed for the tracker's interval checks.
  assign track.at_speed = (state_q == SEQ_READY) | (state_q == SEQ_ARMED) | (state_q == SEQ_PRINT)
                        | (state_q == SEQ_FEED);
  assign line.arm = arm;
  assign line.release_line = release_line;
  assign line.flush = stop;

endmodule
