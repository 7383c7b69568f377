// pkam_port_checker: pundit_kam at its flat ports: one registered response per strobe and
// none without CYC and STB in the clock before, ACK and ERR exclusive, the reset state of
// every output, irq_o low for the clock after a reset.
module pkam_port_checker (
    input logic        clk_i,
    input logic        por_i,
    input logic        rst_i,
    input logic        wb_cyc_i,
    input logic        wb_stb_i,
    input logic [31:0] wb_dat_o,
    input logic        wb_ack_o,
    input logic        wb_err_o,
    input logic        irq_o
);
  logic reset;
  logic reset_q;
  logic strobe_q;
  logic response;
  logic response_q;

  assign reset    = por_i | rst_i;
  assign response = wb_ack_o | wb_err_o;

  always_ff @(posedge clk_i) begin
    reset_q    <= reset;
    strobe_q   <= wb_cyc_i & wb_stb_i;
    response_q <= response;
  end

  a_ack_err_exclusive :
  assert property (@(posedge clk_i) disable iff (reset) !(wb_ack_o && wb_err_o));

  a_response_needs_strobe :
  assert property (@(posedge clk_i) disable iff (reset || reset_q) response |-> strobe_q);

  // A strobe taken at an edge is answered in the next clock, once.
  a_one_response_per_strobe :
  assert property (@(posedge clk_i) disable iff (reset || reset_q)
      response == (strobe_q && !response_q));

  a_reset_outputs :
  assert property (@(posedge clk_i) disable iff (reset)
      reset_q |-> !wb_ack_o && !wb_err_o && wb_dat_o == '0 && !irq_o);

endmodule
