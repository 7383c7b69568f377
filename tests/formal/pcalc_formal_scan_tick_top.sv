// pcalc_formal_scan_tick_top: formal harness of pcalc_scan_tick at a chosen SCAN_DIV; the
// bind below adds the obligations.
module pcalc_formal_scan_tick_top #(
    parameter int SCAN_DIV = 16
) (
    input  logic clk_i,
    input  logic rst_i,
    output logic tick_o
);

  pcalc_tick_if tick_bus ();

  pcalc_scan_tick #(
      .SCAN_DIV(SCAN_DIV)
  ) u_scan_tick (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .tick_out(tick_bus)
  );

  assign tick_o = tick_bus.tick;

endmodule

// div_count_q is the divider's own name for its 20-bit count.
bind pcalc_scan_tick pcalc_formal_scan_tick_props #(
    .SCAN_DIV(SCAN_DIV)
) u_formal_scan_tick_props (
    .clk_i    (clk_i),
    .rst_i    (rst_i),
    .tick     (tick_out.tick),
    .div_count(div_count_q)
);
