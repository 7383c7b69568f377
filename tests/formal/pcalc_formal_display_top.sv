// pcalc_formal_display_top: formal harness of pcalc_display. The tick (any clock) and the
// display register writes are free inputs; the bind below adds the obligation.
module pcalc_formal_display_top (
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

bind pcalc_display pcalc_formal_display_props u_formal_display_props (
    .clk_i     (clk_i),
    .rst_i     (rst_i),
    .disp_com_o(disp_com_o)
);
