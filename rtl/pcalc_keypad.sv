// pcalc_keypad: 4x4 keypad scanner after the listings' section 5-4 (scan_count, key_scan,
// debounce, code_tran): a scan count that stops on the first pressed key, a debounce that
// accepts a key after 61 ticks read pressed, the listings' key code table, and the key
// register read by the sequencer and the host.
module pcalc_keypad
  import pcalc_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_i,
           pcalc_tick_if.sink        tick_in,
    output logic               [3:0] kp_row_o,
    input  logic               [3:0] kp_col_i,
    output logic                     key_valid_o,
    output logic               [3:0] key_code_o,
           pcalc_key_if.keypad       key
);

  localparam int KEYPAD_LINES = 4;
  localparam int SCAN_POS_W = 4;
  localparam int ROW_SEL_W = 2;
  localparam int COL_SEL_W = 2;
  localparam int DEBOUNCE_W = 6;

  // Columns have board pull-ups: all ones is "no key down".
  localparam logic [KEYPAD_LINES-1:0] COLS_RELEASED = '1;
  localparam logic [KEYPAD_LINES-1:0] ONE_LINE = KEYPAD_LINES'(1);
  localparam logic [SCAN_POS_W-1:0] SCAN_POS_FIRST = '0;
  // Debounce: reload on release, count down per tick pressed, accept on reaching 2 (after
  // 61 ticks), then hold at 1 so a key held down gives no second acceptance.
  localparam logic [DEBOUNCE_W-1:0] DEBOUNCE_RELOAD = 6'd63;
  localparam logic [DEBOUNCE_W-1:0] DEBOUNCE_ACCEPT = 6'd2;
  localparam logic [DEBOUNCE_W-1:0] DEBOUNCE_HOLD = 6'd1;

  // The listings' key code table, by scan position (row-major, row 0 first).
  localparam logic [DIGIT_W-1:0] KEY_1 = 4'h1;
  localparam logic [DIGIT_W-1:0] KEY_2 = 4'h2;
  localparam logic [DIGIT_W-1:0] KEY_3 = 4'h3;
  localparam logic [DIGIT_W-1:0] KEY_C = 4'hC;
  localparam logic [DIGIT_W-1:0] KEY_4 = 4'h4;
  localparam logic [DIGIT_W-1:0] KEY_5 = 4'h5;
  localparam logic [DIGIT_W-1:0] KEY_6 = 4'h6;
  localparam logic [DIGIT_W-1:0] KEY_D = 4'hD;
  localparam logic [DIGIT_W-1:0] KEY_7 = 4'h7;
  localparam logic [DIGIT_W-1:0] KEY_8 = 4'h8;
  localparam logic [DIGIT_W-1:0] KEY_9 = 4'h9;
  localparam logic [DIGIT_W-1:0] KEY_E = 4'hE;
  localparam logic [DIGIT_W-1:0] KEY_A = 4'hA;
  localparam logic [DIGIT_W-1:0] KEY_0 = 4'h0;
  localparam logic [DIGIT_W-1:0] KEY_B = 4'hB;
  localparam logic [DIGIT_W-1:0] KEY_F = 4'hF;
  localparam logic [DIGIT_W-1:0] KEY_CODE_RESET = 4'h0;

  function automatic logic [DIGIT_W-1:0] key_code_of(input logic [SCAN_POS_W-1:0] scan_pos);
    logic [DIGIT_W-1:0] code;
    unique case (scan_pos)
      4'd0: code = KEY_1;
      4'd1: code = KEY_2;
      4'd2: code = KEY_3;
      4'd3: code = KEY_C;
      4'd4: code = KEY_4;
      4'd5: code = KEY_5;
      4'd6: code = KEY_6;
      4'd7: code = KEY_D;
      4'd8: code = KEY_7;
      4'd9: code = KEY_8;
      4'd10: code = KEY_9;
      4'd11: code = KEY_E;
      4'd12: code = KEY_A;
      4'd13: code = KEY_0;
      4'd14: code = KEY_B;
      default: code = KEY_F;
    endcase
    return code;
  endfunction

  // One-cold, active-low row drive: row 0 on bit 0.
  function automatic logic [KEYPAD_LINES-1:0] row_drive_of(input logic [ROW_SEL_W-1:0] row);
    return ~(ONE_LINE << row);
  endfunction

  logic [KEYPAD_LINES-1:0] col_sync;
  logic [  SCAN_POS_W-1:0] scan_pos_q;
  logic [  SCAN_POS_W-1:0] scan_pos_next;
  logic [  DEBOUNCE_W-1:0] debounce_q;
  logic [  DEBOUNCE_W-1:0] debounce_next;
  logic [KEYPAD_LINES-1:0] row_q;
  logic                    addressed_pressed;
  logic                    key_accept;
  logic                    key_valid_q;
  logic [     DIGIT_W-1:0] key_code_q;
  logic                    key_avail_q;
  logic                    key_overrun_q;

  pcalc_sync2 #(
      .WIDTH      (KEYPAD_LINES),
      .RESET_VALUE(COLS_RELEASED)
  ) u_col_sync (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .d_i  (kp_col_i),
      .q_o  (col_sync)
  );

  // The row flop changes on the edge that moves the scan position, so by the next tick
  // (at least SCAN_DIV_MIN clocks later) the synchronized columns answer the new row.
  assign addressed_pressed = ~col_sync[scan_pos_q[COL_SEL_W-1:0]];

  always_comb begin
    scan_pos_next = scan_pos_q;
    debounce_next = debounce_q;
    if (tick_in.tick) begin
      if (addressed_pressed) begin
        if (debounce_q != DEBOUNCE_HOLD) begin
          debounce_next = debounce_q - 1'b1;
        end
      end else begin
        scan_pos_next = scan_pos_q + 1'b1;
        debounce_next = DEBOUNCE_RELOAD;
      end
    end
  end

  // Between ticks the counter can rest at 2, so acceptance is the tick that brings it there.
  assign key_accept = tick_in.tick && addressed_pressed && (debounce_next == DEBOUNCE_ACCEPT);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      scan_pos_q <= SCAN_POS_FIRST;
      debounce_q <= DEBOUNCE_RELOAD;
      row_q      <= row_drive_of(SCAN_POS_FIRST[SCAN_POS_W-1-:ROW_SEL_W]);
    end else begin
      scan_pos_q <= scan_pos_next;
      debounce_q <= debounce_next;
      row_q      <= row_drive_of(scan_pos_next[SCAN_POS_W-1-:ROW_SEL_W]);
    end
  end

  // Key register. A key accepted in the clock of a take or of START's discard replaces the
  // dropped one, so it stays available and is no overrun; the discard leaves the code and
  // KEY_OVERRUN alone. An overrun in the clock of a host clear wins, so none is lost.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      key_valid_q   <= 1'b0;
      key_code_q    <= KEY_CODE_RESET;
      key_avail_q   <= 1'b0;
      key_overrun_q <= 1'b0;
    end else begin
      key_valid_q <= key_accept;
      if (key_accept) begin
        key_code_q  <= key_code_of(scan_pos_q);
        key_avail_q <= 1'b1;
      end else if (key.take || key.discard) begin
        key_avail_q <= 1'b0;
      end
      if (key_accept && key_avail_q && !key.take && !key.discard) begin
        key_overrun_q <= 1'b1;
      end else if (key.overrun_clear) begin
        key_overrun_q <= 1'b0;
      end
    end
  end

  assign kp_row_o    = row_q;
  assign key_valid_o = key_valid_q;
  assign key_code_o  = key_code_q;
  assign key.avail   = key_avail_q;
  assign key.code    = key_code_q;
  assign key.overrun = key_overrun_q;

endmodule
