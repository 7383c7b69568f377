// pcalc_scan_tick: the scan clock divider (the listings' scan_gen, section 5-4). A 20-bit
// count runs 0 .. SCAN_DIV-1; tick is high, from a flop, in the clock in which the count
// reads SCAN_DIV-1, so ticks are exactly SCAN_DIV clocks apart and the first one is the
// SCAN_DIV-th clock after reset. One instance feeds both the keypad and display scanners.
module pcalc_scan_tick
  import pcalc_pkg::*;
#(
    parameter int SCAN_DIV = SCAN_DIV_DEFAULT
) (
    input logic clk_i,
    input logic rst_i,
    pcalc_tick_if.source tick_out
);

  if (SCAN_DIV < SCAN_DIV_MIN || SCAN_DIV > SCAN_DIV_MAX) begin : g_scan_div_out_of_range
    $fatal(
        1,
        "pcalc_scan_tick: SCAN_DIV = %0d is outside the specification's range %0d..%0d",
        SCAN_DIV,
        SCAN_DIV_MIN,
        SCAN_DIV_MAX
    );
  end

  // The tick flop is loaded one count early so that it is high exactly while the count
  // reads its last value; the wrap then keys off the flop, not off a second comparator.
  localparam logic [SCAN_CNT_W-1:0] COUNT_BEFORE_LAST = SCAN_CNT_W'(SCAN_DIV - 2);

  logic [SCAN_CNT_W-1:0] div_count_q;
  logic                  tick_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      div_count_q <= '0;
      tick_q      <= 1'b0;
    end else begin
      tick_q <= (div_count_q == COUNT_BEFORE_LAST);
      if (tick_q) begin
        div_count_q <= '0;
      end else begin
        div_count_q <= div_count_q + 1'b1;
      end
    end
  end

  assign tick_out.tick = tick_q;

endmodule
