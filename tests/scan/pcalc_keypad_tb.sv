// pcalc_keypad_tb: flat-port test wrapper of pcalc_keypad; the test drives the scan tick
// and the key register's take, overrun clear and START discard directly.
module pcalc_keypad_tb
  import pcalc_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_i,
    input  logic               tick_i,
    output logic [        3:0] kp_row_o,
    input  logic [        3:0] kp_col_i,
    output logic               key_valid_o,
    output logic [DIGIT_W-1:0] key_code_o,
    output logic               key_avail_o,
    output logic [DIGIT_W-1:0] key_reg_code_o,
    output logic               key_overrun_o,
    input  logic               key_take_i,
    input  logic               key_overrun_clear_i,
    input  logic               key_discard_i
);
  pcalc_tick_if tick_bus ();
  pcalc_key_if key_bus ();

  assign tick_bus.tick = tick_i;
  assign key_bus.take = key_take_i;
  assign key_bus.overrun_clear = key_overrun_clear_i;
  assign key_bus.discard = key_discard_i;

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
  assign key_reg_code_o = key_bus.code;
  assign key_overrun_o = key_bus.overrun;
endmodule
