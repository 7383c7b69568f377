// pcalc_formal_display_props: proof obligation of pcalc_display, bound into it: the
// common drive is one-cold in every clock out of reset.
module pcalc_formal_display_props (
    input logic       clk_i,
    input logic       rst_i,
    input logic [3:0] disp_com_o
);

  // The solver starts every register at any value except this one, so the first clock is
  // in reset and the proof covers every state reachable from reset. The initial value is
  // the formal start state, which a reset cannot give.
  /* verilator lint_off PROCASSINIT */
  logic past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [3:0] com_low;

  // One-cold commons: exactly one line low, so one bit set in the inverted drive.
  assign com_low = ~disp_com_o;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  always_comb begin
    if (!past_valid_q) begin
      m_reset_first : assume (rst_i);
    end
    if (!rst_i) begin
      p_com_one_cold : assert (com_low != '0 && (com_low & (com_low - 4'd1)) == '0);
    end
  end

endmodule
