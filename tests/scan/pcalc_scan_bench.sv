// pcalc_scan_bench: Verilator top of the scan unit tests: the keypad and display units
// with a test-driven tick, scan ticks at the specification's limits and at 400,000, and
// the scan subsystem at the default SCAN_DIV.
module pcalc_scan_bench
  import pcalc_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_i,
    // pcalc_keypad with a driven tick
    input  logic               kp_tick_i,
    output logic [        3:0] kp_row_o,
    input  logic [        3:0] kp_col_i,
    output logic               kp_key_valid_o,
    output logic [DIGIT_W-1:0] kp_key_code_o,
    output logic               kp_key_avail_o,
    output logic [DIGIT_W-1:0] kp_key_reg_code_o,
    output logic               kp_key_overrun_o,
    input  logic               kp_key_take_i,
    input  logic               kp_key_overrun_clear_i,
    input  logic               kp_key_discard_i,
    // pcalc_display with a driven tick
    input  logic               dp_tick_i,
    input  logic               dp_we_i,
    input  logic [       15:0] dp_codes_i,
    output logic [        6:0] dp_seg_o,
    output logic [        3:0] dp_com_o,
    // pcalc_scan_tick at several SCAN_DIV values
    output logic               tick_min_o,
    output logic               tick_small_o,
    output logic               tick_1khz_o,
    output logic               tick_max_o,
    // the scan subsystem at the default SCAN_DIV
    output logic               ch_tick_o,
    output logic [        3:0] ch_kp_row_o,
    input  logic [        3:0] ch_kp_col_i,
    output logic               ch_key_valid_o,
    output logic [DIGIT_W-1:0] ch_key_code_o,
    output logic               ch_key_avail_o,
    input  logic               ch_key_take_i,
    input  logic               ch_we_i,
    input  logic [       15:0] ch_codes_i,
    output logic [        6:0] ch_seg_o,
    output logic [        3:0] ch_com_o
);
  localparam int SCAN_DIV_SMALL = 40;
  localparam int SCAN_DIV_1KHZ = 400000;

  pcalc_keypad_tb u_keypad_tb (
      .clk_i              (clk_i),
      .rst_i              (rst_i),
      .tick_i             (kp_tick_i),
      .kp_row_o           (kp_row_o),
      .kp_col_i           (kp_col_i),
      .key_valid_o        (kp_key_valid_o),
      .key_code_o         (kp_key_code_o),
      .key_avail_o        (kp_key_avail_o),
      .key_reg_code_o     (kp_key_reg_code_o),
      .key_overrun_o      (kp_key_overrun_o),
      .key_take_i         (kp_key_take_i),
      .key_overrun_clear_i(kp_key_overrun_clear_i),
      .key_discard_i      (kp_key_discard_i)
  );

  pcalc_display_tb u_display_tb (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .tick_i      (dp_tick_i),
      .disp_we_i   (dp_we_i),
      .disp_codes_i(dp_codes_i),
      .disp_seg_o  (dp_seg_o),
      .disp_com_o  (dp_com_o)
  );

  pcalc_scan_tick_tb #(
      .SCAN_DIV(SCAN_DIV_MIN)
  ) u_tick_min_tb (
      .clk_i (clk_i),
      .rst_i (rst_i),
      .tick_o(tick_min_o)
  );

  pcalc_scan_tick_tb #(
      .SCAN_DIV(SCAN_DIV_SMALL)
  ) u_tick_small_tb (
      .clk_i (clk_i),
      .rst_i (rst_i),
      .tick_o(tick_small_o)
  );

  pcalc_scan_tick_tb #(
      .SCAN_DIV(SCAN_DIV_1KHZ)
  ) u_tick_1khz_tb (
      .clk_i (clk_i),
      .rst_i (rst_i),
      .tick_o(tick_1khz_o)
  );

  pcalc_scan_tick_tb #(
      .SCAN_DIV(SCAN_DIV_MAX)
  ) u_tick_max_tb (
      .clk_i (clk_i),
      .rst_i (rst_i),
      .tick_o(tick_max_o)
  );

  pcalc_scan_chain_tb #(
      .SCAN_DIV(SCAN_DIV_DEFAULT)
  ) u_chain_tb (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .tick_o      (ch_tick_o),
      .kp_row_o    (ch_kp_row_o),
      .kp_col_i    (ch_kp_col_i),
      .key_valid_o (ch_key_valid_o),
      .key_code_o  (ch_key_code_o),
      .key_avail_o (ch_key_avail_o),
      .key_take_i  (ch_key_take_i),
      .disp_we_i   (ch_we_i),
      .disp_codes_i(ch_codes_i),
      .disp_seg_o  (ch_seg_o),
      .disp_com_o  (ch_com_o)
  );
endmodule
