// pcalc_display: four-digit seven-segment display scanner after the listings' display
// circuit (comcoun, com_encode, bcd_mux, bcd_7seg). Common and segment flops load together
// at each tick, so every digit is lit for exactly SCAN_DIV clocks whatever the sequencer does.
module pcalc_display
  import pcalc_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_i,
           pcalc_tick_if.sink                      tick_in,
           pcalc_disp_if.display                   disp,
    output logic                 [            6:0] disp_seg_o,
    output logic                 [DISP_DIGITS-1:0] disp_com_o
);

  localparam int DIGIT_SEL_W = 2;
  localparam int SEG_W = 7;
  localparam logic [DIGIT_SEL_W-1:0] DIGIT_FIRST = '0;
  localparam logic [DISP_DIGITS-1:0] ONE_DIGIT = DISP_DIGITS'(1);
  localparam logic [DISP_DIGITS-1:0][DIGIT_W-1:0] CODES_ALL_BLANK = {DISP_DIGITS{DISP_CODE_BLANK}};

  // The listings' segment table, {g,f,e,d,c,b,a}, active high.
  localparam logic [SEG_W-1:0] SEG_0 = 7'b0111111;
  localparam logic [SEG_W-1:0] SEG_1 = 7'b0000110;
  localparam logic [SEG_W-1:0] SEG_2 = 7'b1011011;
  localparam logic [SEG_W-1:0] SEG_3 = 7'b1001111;
  localparam logic [SEG_W-1:0] SEG_4 = 7'b1100110;
  localparam logic [SEG_W-1:0] SEG_5 = 7'b1101101;
  localparam logic [SEG_W-1:0] SEG_6 = 7'b1111101;
  localparam logic [SEG_W-1:0] SEG_7 = 7'b0100111;
  localparam logic [SEG_W-1:0] SEG_8 = 7'b1111111;
  localparam logic [SEG_W-1:0] SEG_9 = 7'b1101111;
  localparam logic [SEG_W-1:0] SEG_MINUS = 7'b1000000;
  localparam logic [SEG_W-1:0] SEG_OFF = 7'b0000000;

  function automatic logic [SEG_W-1:0] segments_of(input logic [DIGIT_W-1:0] code);
    logic [SEG_W-1:0] segments;
    unique case (code)
      4'd0: segments = SEG_0;
      4'd1: segments = SEG_1;
      4'd2: segments = SEG_2;
      4'd3: segments = SEG_3;
      4'd4: segments = SEG_4;
      4'd5: segments = SEG_5;
      4'd6: segments = SEG_6;
      4'd7: segments = SEG_7;
      4'd8: segments = SEG_8;
      4'd9: segments = SEG_9;
      DISP_CODE_MINUS: segments = SEG_MINUS;
      default: segments = SEG_OFF;
    endcase
    return segments;
  endfunction

  // One-cold, active-low common for a digit, digit 0 (rightmost) on bit 0.
  function automatic logic [DISP_DIGITS-1:0] com_drive_of(input logic [DIGIT_SEL_W-1:0] digit);
    return ~(ONE_DIGIT << digit);
  endfunction

  logic [DISP_DIGITS-1:0][DIGIT_W-1:0] disp_codes_q;
  logic [DIGIT_SEL_W-1:0]              digit_q;
  logic [DIGIT_SEL_W-1:0]              digit_next;
  logic [DISP_DIGITS-1:0]              com_q;
  logic [      SEG_W-1:0]              seg_q;

  // The 2-bit counter wraps from digit 3 to digit 0 by itself.
  assign digit_next = digit_q + 1'b1;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      disp_codes_q <= CODES_ALL_BLANK;
    end else if (disp.we) begin
      disp_codes_q <= disp.codes;
    end
  end

  // The segment flops read the display register only at a digit boundary, and read it as it
  // was before this edge, so a write shows from the first boundary after the write's edge.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      digit_q <= DIGIT_FIRST;
      com_q   <= com_drive_of(DIGIT_FIRST);
      seg_q   <= SEG_OFF;
    end else if (tick_in.tick) begin
      digit_q <= digit_next;
      com_q   <= com_drive_of(digit_next);
      seg_q   <= segments_of(disp_codes_q[digit_next]);
    end
  end

  assign disp_com_o = com_q;
  assign disp_seg_o = seg_q;

endmodule
