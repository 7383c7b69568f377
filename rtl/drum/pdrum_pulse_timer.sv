// pdrum_pulse_timer: one column's hammer pulse. Started by the scheduler's pick, it waits out
// the strike delay and then holds its hammer flop on for exactly the on-time; a clear ends it
// at once. Busy covers the whole delay and on-time, which the MAX_SIMUL cap counts.
module pdrum_pulse_timer
  import pdrum_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_i,
    input  logic                 start_i,
    input  logic                 clear_i,
    input  logic [  DELAY_W-1:0] delay_i,
    input  logic [ON_TIME_W-1:0] on_time_i,
    output logic                 busy_o,
    output logic                 hammer_o
);

  localparam int COUNT_W = (DELAY_W > ON_TIME_W) ? DELAY_W : ON_TIME_W;
  localparam logic [COUNT_W-1:0] COUNT_ZERO = '0;
  // The tracker and the pick take the first three clocks of DELAY, so the timer waits the
  // rest: DELAY - 3 clocks in PULSE_DELAY, none at the minimum.
  localparam logic [COUNT_W-1:0] PIPE_CLOCKS = COUNT_W'(DELAY_MIN);
  localparam logic [COUNT_W-1:0] WAIT_BIAS = COUNT_W'(DELAY_MIN + 1);

  pulse_state_e               state_q;
  logic         [COUNT_W-1:0] count_q;
  logic         [COUNT_W-1:0] wait_last;
  logic         [COUNT_W-1:0] on_last;
  logic                       no_wait;
  logic                       count_done;

  // Down-counter loads: the last count of each phase is 0.
  assign no_wait = COUNT_W'(delay_i) <= PIPE_CLOCKS;
  assign wait_last = COUNT_W'(delay_i) - WAIT_BIAS;
  assign on_last = COUNT_W'(on_time_i) - 1'b1;
  assign count_done = count_q == COUNT_ZERO;
  assign busy_o = state_q != PULSE_IDLE;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state_q  <= PULSE_IDLE;
      count_q  <= COUNT_ZERO;
      hammer_o <= 1'b0;
    end else if (clear_i) begin
      state_q  <= PULSE_IDLE;
      count_q  <= COUNT_ZERO;
      hammer_o <= 1'b0;
    end else if (start_i) begin
      if (no_wait) begin
        state_q  <= PULSE_ON;
        count_q  <= on_last;
        hammer_o <= 1'b1;
      end else begin
        state_q <= PULSE_DELAY;
        count_q <= wait_last;
      end
    end else begin
      unique case (state_q)
        PULSE_DELAY: begin
          if (count_done) begin
            state_q  <= PULSE_ON;
            count_q  <= on_last;
            hammer_o <= 1'b1;
          end else begin
            count_q <= count_q - 1'b1;
          end
        end
        PULSE_ON: begin
          if (count_done) begin
            state_q  <= PULSE_IDLE;
            hammer_o <= 1'b0;
          end else begin
            count_q <= count_q - 1'b1;
          end
        end
        default: begin
          state_q  <= PULSE_IDLE;
          hammer_o <= 1'b0;
        end
      endcase
    end
  end

endmodule
