// pcalc_formal_keypad_props: proof obligations of pcalc_keypad, bound into it, one
// expression each: rows one-cold, the debounce count within 1..63, key_valid_o one clock long,
// and the key register's drops: KEY_AVAIL falls only at a take or START's discard, after which
// it holds only a key accepted at that edge, with no overrun for it.
module pcalc_formal_keypad_props (
    input logic       clk_i,
    input logic       rst_i,
    input logic [3:0] kp_row_o,
    input logic [5:0] debounce,
    input logic       key_valid_o,
    input logic       key_avail,
    input logic       key_overrun,
    input logic       key_take,
    input logic       key_discard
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
  // At the last edge: a take or a discard was in its clock, KEY_AVAIL and KEY_OVERRUN before it.
  logic drop_q;
  logic key_avail_q;
  logic key_overrun_q;

  // One-cold rows: exactly one line low, so one bit set in the inverted drive.
  assign rows_low = ~kp_row_o;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    if (rst_i) begin
      key_valid_q <= 1'b0;
      drop_q <= 1'b0;
      key_avail_q <= 1'b0;
      key_overrun_q <= 1'b0;
    end else begin
      key_valid_q <= key_valid_o;
      drop_q <= key_take || key_discard;
      key_avail_q <= key_avail;
      key_overrun_q <= key_overrun;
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
      p_avail_falls_only_at_drop : assert (!(key_avail_q && !key_avail && !drop_q));
      // key_valid_o is high in the clock after the edge that accepted a key.
      p_drop_keeps_only_new_key : assert (!(drop_q && key_avail && !key_valid_o));
      p_no_overrun_at_drop : assert (!(drop_q && !key_overrun_q && key_overrun));
    end
  end

endmodule
