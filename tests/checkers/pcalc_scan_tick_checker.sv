// pcalc_scan_tick_checker: the scan tick is high exactly in every SCAN_DIV-th clock after
// reset, for one clock, with no drift; bound into every pcalc_scan_tick.
module pcalc_scan_tick_checker
  import pcalc_pkg::*;
#(
    parameter int SCAN_DIV = SCAN_DIV_DEFAULT
) (
    input logic clk_i,
    input logic rst_i,
    input logic tick
);
  localparam logic [SCAN_CNT_W-1:0] LAST_COUNT = SCAN_CNT_W'(SCAN_DIV - 1);

  // Clocks since the last tick (or reset), counted independently of the unit's counter.
  logic [SCAN_CNT_W-1:0] clocks_q;

  always_ff @(posedge clk_i) begin
    if (rst_i || clocks_q == LAST_COUNT) begin
      clocks_q <= '0;
    end else begin
      clocks_q <= clocks_q + 1'b1;
    end
  end

  a_tick_not_early :
  assert property (@(posedge clk_i) disable iff (rst_i) tick |-> clocks_q == LAST_COUNT)
  else $error("scan tick before SCAN_DIV clocks");

  a_tick_not_late :
  assert property (@(posedge clk_i) disable iff (rst_i) clocks_q == LAST_COUNT |-> tick)
  else $error("no scan tick after SCAN_DIV clocks");
endmodule
