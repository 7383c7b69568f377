// pcalc_key_take_checker: keys raised by the keypad against the KEY instructions that take them.
// Always: the take strobe comes exactly from a KEY instruction in X, the discard exactly from
// START, and the key register holds a key exactly when one was raised and neither a KEY
// instruction nor START's edge has dropped it since. With the calculator program armed by its
// test: no key raised while it runs is lost or left untaken, and no KEY instruction finds the
// register empty.
module pcalc_key_take_checker
  import pcalc_pkg::*;
(
    input logic               clk_i,
    input logic               rst_i,
    input logic               running,
    input logic               start,        // START reaching the sequencer
    input logic               key_discard,  // START's drop of the unread key
    input logic               issue,
    input op_e                op,
    input logic               key_valid_o,  // the keypad raises a key
    input logic [DIGIT_W-1:0] key_code_o,
    input logic               key_avail,
    input logic [DIGIT_W-1:0] key_code,
    input logic               key_take
);

  // The calculator test arms the calculator program's rules while that program is loaded.
  import "DPI-C" function bit pcalc_calc_key_rules_armed();

  // The calculator chapter: every key is processed in far less than the shortest time
  // between two accepted keys, 61 scan ticks at the smallest SCAN_DIV.
  localparam int KEY_TAKE_LIMIT = 61 * SCAN_DIV_MIN;
  localparam int AGE_W = $clog2(KEY_TAKE_LIMIT + 1);
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(KEY_TAKE_LIMIT);

  logic armed_q;
  logic key_in_x_q;  // X holds a KEY instruction this clock
  logic held_q;  // a raised key neither taken nor discarded, from before this clock
  logic [DIGIT_W-1:0] held_code_q;
  logic held_in_run_q;  // ... raised while running, and RUNNING has not fallen since
  logic [AGE_W-1:0] held_age_q;  // clocks since it was raised, saturating
  logic pending;  // a raised key neither taken nor discarded, this clock included
  logic [DIGIT_W-1:0] pending_code;
  logic pending_in_run;

  // A key raised in a clock is in the key register in that clock, and a KEY instruction in X
  // or START's discard in that clock drops it. A key raised at START's accepting edge is
  // raised in the clock after it, so it stays; RUNNING is high from that edge, so it is a key
  // raised while running.
  assign pending = key_valid_o || held_q;
  assign pending_code = key_valid_o ? key_code_o : held_code_q;
  assign pending_in_run = running && (key_valid_o || held_in_run_q);

  always_ff @(posedge clk_i) begin
    armed_q <= pcalc_calc_key_rules_armed();
    held_code_q <= pending_code;
    if (rst_i) begin
      key_in_x_q <= 1'b0;
      held_q <= 1'b0;
      held_in_run_q <= 1'b0;
      held_age_q <= '0;
    end else begin
      key_in_x_q <= issue && (op == OP_KEY);
      held_q <= pending && !key_in_x_q && !key_discard;
      held_in_run_q <= pending_in_run && !key_in_x_q && !key_discard;
      if (key_valid_o) begin
        held_age_q <= AGE_W'(1);
      end else if (held_age_q != AGE_LIMIT) begin
        held_age_q <= held_age_q + AGE_W'(1);
      end
    end
  end

  a_take_is_key_instruction :
  assert property (@(posedge clk_i) disable iff (rst_i) key_take == key_in_x_q)
  else
    $error("key take strobe %0b with%s a KEY instruction in X", key_take, key_in_x_q ? "" : "out");

  // The host port drops the unread key in START's accepting clock and in no other.
  a_discard_is_start :
  assert property (@(posedge clk_i) disable iff (rst_i) key_discard == start)
  else $error("key discard %0b with%s START accepted", key_discard, start ? "" : "out");

  // After START's edge the register holds a key exactly when one was raised at that edge.
  a_start_drops_unread_key :
  assert property (@(posedge clk_i) disable iff (rst_i) start |=> key_avail == key_valid_o)
  else
    $error(
        "KEY_AVAIL %0b after START's edge, %s at that edge",
        key_avail,
        key_valid_o ? "a key was raised" : "no key was raised"
    );

  // RUNNING rises at START's edge, so a key raised there counts as raised while running and
  // the calculator rules below make the program take it.
  a_start_runs_from_edge :
  assert property (@(posedge clk_i) disable iff (rst_i) start |=> running)
  else $error("RUNNING low in the clock after START's accepting edge");

  a_key_register_holds_raised_key :
  assert property (@(posedge clk_i) disable iff (rst_i) key_avail == pending)
  else
    $error(
        "KEY_AVAIL %0b, but %s",
        key_avail,
        pending ? "a raised key is untaken" : "every raised key was taken or discarded"
    );

  a_key_register_code :
  assert property (@(posedge clk_i) disable iff (rst_i) pending |-> key_code == pending_code)
  else $error("key register code %0d, the untaken raised key is %0d", key_code, pending_code);

  a_calc_no_key_lost :
  assert property (@(posedge clk_i) disable iff (rst_i)
      armed_q && key_valid_o && held_q |-> !held_in_run_q)
  else
    $error(
        "calculator: key %0d raised while key %0d, raised while running, was untaken",
        key_code_o,
        held_code_q
    );

  a_calc_key_taken_in_time :
  assert property (@(posedge clk_i) disable iff (rst_i)
      armed_q && held_q && held_in_run_q |-> held_age_q != AGE_LIMIT)
  else
    $error(
        "calculator: key %0d untaken %0d clocks after it was raised", held_code_q, KEY_TAKE_LIMIT
    );

  // START's edge has dropped the stale key, so the program takes only keys raised from that
  // edge on, each with one KEY instruction, and never runs a KEY on an empty register.
  a_calc_key_instruction_finds_key :
  assert property (@(posedge clk_i) disable iff (rst_i) armed_q && key_in_x_q |-> pending)
  else $error("calculator: a KEY instruction found no raised key");

endmodule
