// pcalc_display_tb: flat-port test wrapper of pcalc_display; the test drives the scan
// tick and the display register write directly.
module pcalc_display_tb (
    input  logic        clk_i,
    input  logic        rst_i,
    input  logic        tick_i,
    input  logic        disp_we_i,
    input  logic [15:0] disp_codes_i,
    output logic [ 6:0] disp_seg_o,
    output logic [ 3:0] disp_com_o
);
  pcalc_tick_if tick_bus ();
  pcalc_disp_if disp_bus ();

  assign tick_bus.tick = tick_i;
  assign disp_bus.we = disp_we_i;
  assign disp_bus.codes = disp_codes_i;

  pcalc_display u_display (
      .clk_i     (clk_i),
      .rst_i     (rst_i),
      .tick_in   (tick_bus),
      .disp      (disp_bus),
      .disp_seg_o(disp_seg_o),
      .disp_com_o(disp_com_o)
  );
endmodule
