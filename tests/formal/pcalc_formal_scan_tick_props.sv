// pcalc_formal_scan_tick_props: proof obligations of pcalc_scan_tick, bound into it, one
// expression each: no tick in two consecutive clocks, the divider count below SCAN_DIV.
module pcalc_formal_scan_tick_props
  import pcalc_pkg::SCAN_CNT_W;
#(
    parameter int SCAN_DIV = 16
) (
    input logic                  clk_i,
    input logic                  rst_i,
    input logic                  tick,
    input logic [SCAN_CNT_W-1:0] div_count
);

  localparam logic [SCAN_CNT_W-1:0] DIV_COUNT_LIMIT = SCAN_CNT_W'(SCAN_DIV);

  // The solver starts every register at any value except this one, so the first clock is
  // in reset and the proof covers every state reachable from reset. The initial value is
  // the formal start state, which a reset cannot give.
  /* verilator lint_off PROCASSINIT */
  logic past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic tick_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    if (rst_i) begin
      tick_q <= 1'b0;
    end else begin
      tick_q <= tick;
    end
  end

  always_comb begin
    if (!past_valid_q) begin
      m_reset_first : assume (rst_i);
    end
    if (!rst_i) begin
      p_tick_not_consecutive : assert (!(tick_q && tick));
      p_div_count_below : assert (div_count < DIV_COUNT_LIMIT);
    end
  end

endmodule
