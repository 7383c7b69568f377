// pcom_glitch_filter: digital glitch filter for a synchronized input. A new level must hold
// for width_i consecutive clocks before the filtered level takes it, so a pulse or a gap
// shorter than that yields no edge; rise_o marks the first clock of a filtered high level.
module pcom_glitch_filter #(
    parameter int WIDTH_W = 16
) (
    input  logic               clk_i,
    input  logic               rst_i,
    input  logic               d_i,
    input  logic [WIDTH_W-1:0] width_i,
    output logic               level_o,
    output logic               rise_o
);

  localparam logic [WIDTH_W-1:0] COUNT_ZERO = '0;

  // The count is compared one bit wider, so a width of 0 passes at once, as a width of 1.
  logic [WIDTH_W-1:0] count_q;
  logic [  WIDTH_W:0] count_plus_one;
  logic               changed;
  logic               held;

  assign count_plus_one = {1'b0, count_q} + 1'b1;
  assign changed = d_i != level_o;
  assign held = count_plus_one >= {1'b0, width_i};

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      count_q <= COUNT_ZERO;
      level_o <= 1'b0;
      rise_o  <= 1'b0;
    end else if (!changed) begin
      count_q <= COUNT_ZERO;
      rise_o  <= 1'b0;
    end else if (held) begin
      count_q <= COUNT_ZERO;
      level_o <= d_i;
      rise_o  <= d_i;
    end else begin
      count_q <= count_plus_one[WIDTH_W-1:0];
      rise_o  <= 1'b0;
    end
  end

endmodule
