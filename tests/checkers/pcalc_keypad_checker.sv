// pcalc_keypad_checker: rows one-cold and following a shadow scan count, key_valid_o
// exactly when the shadow debounce count arrives at 2, and the key register rules (a take or
// START's discard drops the key); bound into every pcalc_keypad. The shadow reads the columns
// at the synchronizer's output.
module pcalc_keypad_checker
  import pcalc_pkg::*;
(
    input logic               clk_i,
    input logic               rst_i,
    input logic               tick,
    input logic [        3:0] kp_row_o,
    input logic [        3:0] col_sync,
    input logic               key_valid_o,
    input logic [DIGIT_W-1:0] key_code_o,
    input logic               key_avail,
    input logic [DIGIT_W-1:0] key_code,
    input logic               key_overrun,
    input logic               key_take,
    input logic               key_overrun_clear,
    input logic               key_discard
);
  localparam logic [5:0] DEBOUNCE_RELOAD = 6'd63;
  localparam logic [5:0] DEBOUNCE_ACCEPT = 6'd2;
  localparam logic [5:0] DEBOUNCE_FLOOR = 6'd1;

  // The listings' key code table by scan position.
  function automatic logic [3:0] code_of(input logic [3:0] position);
    case (position)
      4'd0: code_of = 4'h1;
      4'd1: code_of = 4'h2;
      4'd2: code_of = 4'h3;
      4'd3: code_of = 4'hC;
      4'd4: code_of = 4'h4;
      4'd5: code_of = 4'h5;
      4'd6: code_of = 4'h6;
      4'd7: code_of = 4'hD;
      4'd8: code_of = 4'h7;
      4'd9: code_of = 4'h8;
      4'd10: code_of = 4'h9;
      4'd11: code_of = 4'hE;
      4'd12: code_of = 4'hA;
      4'd13: code_of = 4'h0;
      4'd14: code_of = 4'hB;
      default: code_of = 4'hF;
    endcase
  endfunction

  logic [3:0] shadow_count_q;
  logic [5:0] shadow_debounce_q;
  logic       in_reset_q;
  logic       addressed_pressed;
  logic       accept;

  assign addressed_pressed = !col_sync[shadow_count_q[1:0]];
  assign accept = tick && addressed_pressed && shadow_debounce_q == DEBOUNCE_ACCEPT + 6'd1;

  always_ff @(posedge clk_i) begin
    in_reset_q <= rst_i;
    if (rst_i) begin
      shadow_count_q <= '0;
      shadow_debounce_q <= DEBOUNCE_RELOAD;
    end else if (tick) begin
      if (!addressed_pressed) begin
        shadow_count_q <= shadow_count_q + 4'd1;
        shadow_debounce_q <= DEBOUNCE_RELOAD;
      end else if (shadow_debounce_q > DEBOUNCE_FLOOR) begin
        shadow_debounce_q <= shadow_debounce_q - 6'd1;
      end
    end
  end

  a_rows_one_cold :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot(~kp_row_o))
  else $error("kp_row_o is not one-cold");

  // The row flop may follow the count one clock late; it never lags further.
  a_rows_follow_count :
  assert property (@(posedge clk_i) disable iff (rst_i || in_reset_q) !$past(
      tick
  ) |-> kp_row_o == ~(4'b0001 << shadow_count_q[3:2]))
  else $error("kp_row_o does not drive the row of the scan count");

  a_valid_at_two :
  assert property (@(posedge clk_i) disable iff (rst_i) accept |=> key_valid_o)
  else $error("debounce count arrived at 2 without key_valid_o");

  a_valid_only_at_two :
  assert property (@(posedge clk_i) disable iff (rst_i || in_reset_q) key_valid_o |-> $past(accept))
  else $error("key_valid_o without the debounce count arriving at 2");

  a_code_of_position :
  assert property (@(posedge clk_i) disable iff (rst_i) accept |=> key_code_o == code_of(
      $past(shadow_count_q)
  ) && key_code == key_code_o)
  else $error("accepted key code is not the table code of the scan position");

  a_code_held :
  assert property (@(posedge clk_i) disable iff (rst_i || in_reset_q) !key_valid_o |-> $stable(
      key_code_o
  ))
  else $error("key_code_o changed without a key");

  a_avail_on_accept :
  assert property (@(posedge clk_i) disable iff (rst_i) accept |=> key_avail)
  else $error("accepted key is not available");

  a_take_clears :
  assert property (@(posedge clk_i) disable iff (rst_i) key_take && !accept |=> !key_avail)
  else $error("take did not clear KEY_AVAIL");

  a_discard_clears :
  assert property (@(posedge clk_i) disable iff (rst_i) key_discard && !accept |=> !key_avail)
  else $error("START's discard did not clear KEY_AVAIL");

  // The discard drops only the key's availability: the code stays for the host to read.
  a_discard_keeps_code :
  assert property (@(posedge clk_i) disable iff (rst_i) key_discard && !accept |=> $stable(
      key_code
  ))
  else $error("START's discard changed the key register's code");

  a_avail_holds :
  assert property (@(posedge clk_i) disable iff (rst_i)
      !key_take && !key_discard && !accept |=> key_avail == $past(
      key_avail
  ))
  else $error("KEY_AVAIL changed with no key, no take and no discard");

  a_overrun_on_unread :
  assert property (@(posedge clk_i) disable iff (rst_i)
      accept && key_avail && !key_take && !key_discard |=> key_overrun)
  else $error("key accepted over an unread key without KEY_OVERRUN");

  a_no_overrun_on_take :
  assert property (@(posedge clk_i) disable iff (rst_i)
      accept && key_take && !key_overrun |=> !key_overrun)
  else $error("key accepted in the clock of a take set KEY_OVERRUN");

  a_no_overrun_on_discard :
  assert property (@(posedge clk_i) disable iff (rst_i)
      accept && key_discard && !key_overrun |=> !key_overrun)
  else $error("key accepted in the clock of START's discard set KEY_OVERRUN");

  // KEY_OVERRUN rises only for a key accepted over an unread one that nothing drops.
  a_overrun_only_on_unread :
  assert property (@(posedge clk_i) disable iff (rst_i)
      !key_overrun && !(accept && key_avail && !key_take && !key_discard) |=> !key_overrun)
  else $error("KEY_OVERRUN set with no key accepted over an unread one");

  a_overrun_sticky :
  assert property (@(posedge clk_i) disable iff (rst_i)
      key_overrun && !key_overrun_clear |=> key_overrun)
  else $error("KEY_OVERRUN cleared without a host clear");

  a_overrun_cleared :
  assert property (@(posedge clk_i) disable iff (rst_i)
      key_overrun_clear && !(accept && key_avail && !key_take && !key_discard) |=> !key_overrun)
  else $error("host clear did not clear KEY_OVERRUN");
endmodule
