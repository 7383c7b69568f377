// pcalc_display_checker: com one-cold and moving only on the clock after a tick, segments
// steady while a digit is lit, and both equal to a shadow of the display register loaded
// only at digit boundaries; bound into every pcalc_display.
module pcalc_display_checker
  import pcalc_pkg::*;
(
    input logic        clk_i,
    input logic        rst_i,
    input logic        tick,
    input logic        disp_we,
    input logic [15:0] disp_codes,
    input logic [ 6:0] disp_seg_o,
    input logic [ 3:0] disp_com_o
);
  localparam int DISPLAY_DIGITS = 4;
  localparam logic [15:0] REGISTER_BLANK = {DISPLAY_DIGITS{DISP_CODE_BLANK}};
  localparam logic [6:0] SEGMENTS_OFF = 7'b0000000;

  // The listings' segment table, {g,f,e,d,c,b,a}.
  function automatic logic [6:0] segments_of(input logic [3:0] code);
    case (code)
      4'd0: segments_of = 7'b0111111;
      4'd1: segments_of = 7'b0000110;
      4'd2: segments_of = 7'b1011011;
      4'd3: segments_of = 7'b1001111;
      4'd4: segments_of = 7'b1100110;
      4'd5: segments_of = 7'b1101101;
      4'd6: segments_of = 7'b1111101;
      4'd7: segments_of = 7'b0100111;
      4'd8: segments_of = 7'b1111111;
      4'd9: segments_of = 7'b1101111;
      DISP_CODE_MINUS: segments_of = 7'b1000000;
      default: segments_of = SEGMENTS_OFF;
    endcase
  endfunction

  logic [15:0] shadow_register_q;
  logic [ 1:0] shadow_digit_q;
  logic [ 6:0] shadow_segments_q;
  logic        in_reset_q;
  logic [ 1:0] next_digit;

  assign next_digit = shadow_digit_q + 2'd1;

  always_ff @(posedge clk_i) begin
    in_reset_q <= rst_i;
    if (rst_i) begin
      shadow_register_q <= REGISTER_BLANK;
      shadow_digit_q <= '0;
      shadow_segments_q <= SEGMENTS_OFF;
    end else begin
      if (tick) begin
        shadow_digit_q <= next_digit;
        shadow_segments_q <= segments_of(shadow_register_q[4*next_digit+:4]);
      end
      if (disp_we) begin
        shadow_register_q <= disp_codes;
      end
    end
  end

  a_com_one_cold :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot(~disp_com_o))
  else $error("disp_com_o is not one-cold");

  a_com_at_boundary :
  assert property (@(posedge clk_i) disable iff (rst_i) disp_com_o == ~(4'b0001 << shadow_digit_q))
  else $error("disp_com_o is not the digit selected by the ticks since reset");

  a_segments_from_register :
  assert property (@(posedge clk_i) disable iff (rst_i) disp_seg_o == shadow_segments_q)
  else $error("disp_seg_o differs from the display register as loaded at the boundary");

  // Port-only form of the same rule: nothing moves between boundaries.
  a_steady_mid_digit :
  assert property (@(posedge clk_i) disable iff (rst_i || in_reset_q) !$past(
      tick
  ) |-> $stable(
      disp_com_o
  ) && $stable(
      disp_seg_o
  ))
  else $error("disp_com_o or disp_seg_o changed mid-digit");
endmodule
