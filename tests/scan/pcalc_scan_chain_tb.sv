// pcalc_scan_chain_tb: the scan subsystem as the top level wires it (one scan tick feeding
// the keypad and the display), with flat ports, for runs at a given SCAN_DIV.
module pcalc_scan_chain_tb
  import pcalc_pkg::*;
#(
    parameter int SCAN_DIV = SCAN_DIV_DEFAULT
) (
    input  logic               clk_i,
    input  logic               rst_i,
    output logic               tick_o,
    output logic [        3:0] kp_row_o,
    input  logic [        3:0] kp_col_i,
    output logic               key_valid_o,
    output logic [DIGIT_W-1:0] key_code_o,
    output logic               key_avail_o,
    input  logic               key_take_i,
    input  logic               disp_we_i,
    input  logic [       15:0] disp_codes_i,
    output logic [        6:0] disp_seg_o,
    output logic [        3:0] disp_com_o
);
  pcalc_tick_if tick_bus ();
  pcalc_key_if key_bus ();
  pcalc_disp_if disp_bus ();

  assign key_bus.take = key_take_i;
  // The chain has no host: no overrun clear and no START discard.
  assign key_bus.overrun_clear = 1'b0;
  assign key_bus.discard = 1'b0;
  assign disp_bus.we = disp_we_i;
  assign disp_bus.codes = disp_codes_i;

  pcalc_scan_tick #(
      .SCAN_DIV(SCAN_DIV)
  ) u_scan_tick (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .tick_out(tick_bus)
  );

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

  pcalc_display u_display (
      .clk_i     (clk_i),
      .rst_i     (rst_i),
      .tick_in   (tick_bus),
      .disp      (disp_bus),
      .disp_seg_o(disp_seg_o),
      .disp_com_o(disp_com_o)
  );

  assign tick_o = tick_bus.tick;
  assign key_avail_o = key_bus.avail;
endmodule
