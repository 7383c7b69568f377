// pcalc_formal_keypad_props: proof obligations of pcalc_keypad, bound into it, one
// expression each: rows one-cold, the debounce count within 1..63, key_valid_o one clock long.
module pcalc_formal_keypad_props (
    input logic       clk_i,
    input logic       rst_i,
    input logic [3:0] kp_row_o,
    input logic [5:0] debounce,
    input logic       key_valid_o
);

  localparam logic [5:0] DEBOUNCE_FLOOR = 6'd1;

  // The solver starts every register at any value except this one, so the first clock is
  // in reset and the proof covers every state reachable from reset. The initial value is
  // the formal start state, which a reset cannot give.
  /* verilator lint_off PROCASSINIT */
  logic past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic key_valid_q;
  logic [3:0] rows_low;

  // One-cold rows: exactly one line low, so one bit set in the inverted drive.
  assign rows_low = ~kp_row_o;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    if (rst_i) begin
      key_valid_q <= 1'b0;
    end else begin
      key_valid_q <= key_valid_o;
    end
  end

  always_comb begin
    if (!past_valid_q) begin
      m_reset_first : assume (rst_i);
    end
    if (!rst_i) begin
      // 63, the top of the range, is the 6-bit count's full scale: only the floor can break.
      p_rows_one_cold : assert (rows_low != '0 && (rows_low & (rows_low - 4'd1)) == '0);
      p_debounce_range : assert (debounce >= DEBOUNCE_FLOOR);
      p_key_valid_one_clock : assert (!(key_valid_q && key_valid_o));
    end
  end

endmodule
