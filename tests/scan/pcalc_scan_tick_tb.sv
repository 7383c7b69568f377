// pcalc_scan_tick_tb: flat-port test wrapper of pcalc_scan_tick (a Verilator top cannot
// have interface ports).
module pcalc_scan_tick_tb #(
    parameter int SCAN_DIV = pcalc_pkg::SCAN_DIV_DEFAULT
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
