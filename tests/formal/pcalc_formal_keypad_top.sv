// pcalc_formal_keypad_top: formal harness of pcalc_keypad. The tick (any clock, not only
// every SCAN_DIV-th), the columns, the take, START's discard and the overrun clear are free
// inputs; the bind below adds the obligations.
module pcalc_formal_keypad_top
  import pcalc_pkg::DIGIT_W;
(
    input  logic               clk_i,
    input  logic               rst_i,
    input  logic               tick_i,
    input  logic [        3:0] kp_col_i,
    input  logic               take_i,
    input  logic               overrun_clear_i,
    input  logic               discard_i,
    output logic [        3:0] kp_row_o,
    output logic               key_valid_o,
    output logic [        3:0] key_code_o,
    output logic               key_avail_o,
    output logic [DIGIT_W-1:0] key_code_reg_o,
    output logic               key_overrun_o
);

  pcalc_tick_if tick_bus ();
  pcalc_key_if key_bus ();

  assign tick_bus.tick = tick_i;
  assign key_bus.take = take_i;
  assign key_bus.overrun_clear = overrun_clear_i;
  assign key_bus.discard = discard_i;

  pcalc_keypad u_keypad (
      .clk_i      (clk_i),
      .rst_i      (rst_i),
      .tick_in    (tick_bus),
      .kp_row_o   (kp_row_o),
      .kp_col_i   (kp_col_i),
      .key_valid_o(key_valid_o),
      .key_code_o (key_code_o),
      .key        (key_bus)
  );

  assign key_avail_o = key_bus.avail;
  assign key_code_reg_o = key_bus.code;
  assign key_overrun_o = key_bus.overrun;

endmodule

// debounce_q is the keypad's own name for its 6-bit debounce count.
bind pcalc_keypad pcalc_formal_keypad_props u_formal_keypad_props (
    .clk_i      (clk_i),
    .rst_i      (rst_i),
    .kp_row_o   (kp_row_o),
    .debounce   (debounce_q),
    .key_valid_o(key_valid_o),
    .key_avail  (key.avail),
    .key_overrun(key.overrun),
    .key_take   (key.take),
    .key_discard(key.discard)
);
