// pvfd_fil: AC filament driver. A period of 2H clocks drives leg A for H - D clocks after a
// dead time of D, then leg B the same way; H and D are taken from the register copies at the
// first edge of each period. Both legs are flops and are never high together.
module pvfd_fil
  import pvfd_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_i,
           pvfd_fil_if.fil fil,
    output logic           fil_a_o,
    output logic           fil_b_o
);

  localparam logic [FIL_COUNT_W-1:0] COUNT_FIRST = '0;

  fil_state_e                   state_q;
  logic       [FIL_COUNT_W-1:0] count_q;
  logic       [ FIL_HALF_W-1:0] half_active_q;
  logic       [ FIL_DEAD_W-1:0] dead_active_q;
  logic                         leg_a_q;
  logic                         leg_b_q;

  logic                         running;
  logic       [FIL_COUNT_W-1:0] count_inc;
  logic       [FIL_COUNT_W-1:0] period_last;
  logic       [FIL_COUNT_W-1:0] half_wide;
  logic       [FIL_COUNT_W-1:0] leg_b_first;
  logic                         period_end;
  logic                         period_start;

  assign running = state_q == FIL_RUN;
  assign count_inc = count_q + 1'b1;
  assign half_wide = FIL_COUNT_W'(half_active_q);
  // 2H - 1 and H + D fit the counter's width, as H is at most 65,535 and D is below H.
  assign period_last = {half_active_q, 1'b0} - 1'b1;
  assign leg_b_first = half_wide + FIL_COUNT_W'(dead_active_q);
  assign period_end = running & (count_q == period_last);
  assign period_start = fil.en & (~running | period_end);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state_q       <= FIL_OFF;
      count_q       <= COUNT_FIRST;
      half_active_q <= FIL_HALF_RESET;
      dead_active_q <= FIL_DEAD_RESET;
    end else if (period_start) begin
      state_q       <= FIL_RUN;
      count_q       <= COUNT_FIRST;
      half_active_q <= fil.half;
      dead_active_q <= fil.dead;
    end else if (~fil.en) begin
      state_q <= FIL_OFF;
      count_q <= COUNT_FIRST;
    end else begin
      count_q <= count_inc;
    end
  end

  // The leg flops take the value of the next clock. A period's first clock is dead time (D is
  // at least 1), and the counter never passes 2H - 1, so leg B needs no upper bound.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      leg_a_q <= 1'b0;
      leg_b_q <= 1'b0;
    end else if (period_start | ~fil.en) begin
      leg_a_q <= 1'b0;
      leg_b_q <= 1'b0;
    end else begin
      leg_a_q <= (count_inc >= FIL_COUNT_W'(dead_active_q)) & (count_inc < half_wide);
      leg_b_q <= count_inc >= leg_b_first;
    end
  end

  assign fil.running = running;
  assign fil_a_o = leg_a_q;
  assign fil_b_o = leg_b_q;

endmodule
