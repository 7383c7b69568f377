// pundit_calc: top level of the calculator logic die. Flat ports; every unit connected
// through the interface instances below. Every output comes from a flop inside a unit.
module pundit_calc
  import pcalc_pkg::*;
#(
    parameter int DIGITS   = DIGITS_DEFAULT,
    parameter int SCAN_DIV = SCAN_DIV_DEFAULT
) (
    input  logic                   clk_i,
    input  logic                   rst_i,
    input  logic [           11:2] wb_adr_i,
    input  logic [            3:0] wb_sel_i,
    input  logic                   wb_cyc_i,
    input  logic                   wb_stb_i,
    input  logic                   wb_we_i,
    input  logic [     HOST_W-1:0] wb_dat_i,
    output logic [     HOST_W-1:0] wb_dat_o,
    output logic                   wb_ack_o,
    output logic                   wb_err_o,
    output logic [            3:0] kp_row_o,
    input  logic [            3:0] kp_col_i,
    output logic [            6:0] disp_seg_o,
    output logic [DISP_DIGITS-1:0] disp_com_o,
    output logic                   key_valid_o,
    output logic [            3:0] key_code_o,
    output logic                   irq_o
);

  // Parameter ranges are the specification's; anything outside fails elaboration.
  if (DIGITS < DIGITS_MIN || DIGITS > DIGITS_MAX) begin : g_digits_range
    $fatal(
        1,
        "DIGITS = %0d is outside the specification's range %0d..%0d",
        DIGITS,
        DIGITS_MIN,
        DIGITS_MAX
    );
  end
  if (SCAN_DIV < SCAN_DIV_MIN || SCAN_DIV > SCAN_DIV_MAX) begin : g_scan_div_range
    $fatal(
        1,
        "SCAN_DIV = %0d is outside the specification's range %0d..%0d",
        SCAN_DIV,
        SCAN_DIV_MIN,
        SCAN_DIV_MAX
    );
  end

  pcalc_ctrl_if ctrl_bus ();
  pcalc_fetch_if fetch_bus ();
  pcalc_pstore_host_if pstore_host_bus ();
  pcalc_rf_host_if rf_host_bus ();
  pcalc_rf_if #(.DIGITS(DIGITS)) rf_bus ();
  pcalc_issue_if issue_bus ();
  pcalc_key_if key_bus ();
  pcalc_disp_if disp_bus ();
  pcalc_tick_if tick_bus ();

  pcalc_wb_slave u_wb_slave (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .wb_adr_i(wb_adr_i),
      .wb_sel_i(wb_sel_i),
      .wb_cyc_i(wb_cyc_i),
      .wb_stb_i(wb_stb_i),
      .wb_we_i (wb_we_i),
      .wb_dat_i(wb_dat_i),
      .wb_dat_o(wb_dat_o),
      .wb_ack_o(wb_ack_o),
      .wb_err_o(wb_err_o),
      .irq_o   (irq_o),
      .ctrl    (ctrl_bus),
      .pstore  (pstore_host_bus),
      .rf      (rf_host_bus),
      .key     (key_bus)
  );

  pcalc_pstore u_pstore (
      .clk_i(clk_i),
      .fetch(fetch_bus),
      .host (pstore_host_bus)
  );

  pcalc_useq #(
      .DIGITS(DIGITS)
  ) u_useq (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .ctrl (ctrl_bus),
      .fetch(fetch_bus),
      .issue(issue_bus),
      .key  (key_bus)
  );

  pcalc_exec #(
      .DIGITS(DIGITS)
  ) u_exec (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .issue(issue_bus),
      .rf   (rf_bus),
      .key  (key_bus),
      .disp (disp_bus)
  );

  pcalc_regfile #(
      .DIGITS(DIGITS)
  ) u_regfile (
      .clk_i(clk_i),
      .rf   (rf_bus),
      .host (rf_host_bus)
  );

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

endmodule
