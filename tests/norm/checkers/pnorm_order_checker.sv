// pnorm_order_checker: a shadow queue of the accepted operands' tags and formats. Each
// result must carry the oldest outstanding tag (nothing lost, duplicated or reordered), and
// its point, exponent and non-zero digits must fit the format and precision of its operand.
module pnorm_order_checker #(
    parameter int OUT_DIGITS = pnorm_pkg::OUT_DIGITS_DEFAULT,
    parameter int EXP_W      = pnorm_pkg::EXP_W_DEFAULT,
    parameter int TAG_W      = pnorm_pkg::TAG_W_DEFAULT
) (
    input logic                                     clk_i,
    input logic                                     rst_i,
    input logic                                     in_valid_i,
    input logic                                     in_ready_o,
    input logic [             pnorm_pkg::FMT_W-1:0] in_format_i,
    input logic [            pnorm_pkg::PREC_W-1:0] in_prec_i,
    input logic [                        TAG_W-1:0] in_tag_i,
    input logic                                     out_valid_o,
    input logic                                     out_ready_i,
    input logic [pnorm_pkg::DIGIT_W*OUT_DIGITS-1:0] out_coef_o,
    input logic [                        EXP_W-1:0] out_exp_o,
    input logic [           pnorm_pkg::POINT_W-1:0] out_point_o,
    input logic [                        TAG_W-1:0] out_tag_o,
    input logic [            pnorm_pkg::FLAG_W-1:0] out_flags_o
);

  import pnorm_pkg::*;

  // A power of two above the block's capacity, so the pointers wrap on their own.
  localparam int DEPTH = 8;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  localparam int ENG_POINT_MAX = ENG_GROUP;
  localparam logic [PREC_W-1:0] SIG_PREC_MAX = PREC_W'(OUT_DIGITS);
  localparam logic [PREC_W-1:0] FIX_PREC_MAX = PREC_W'(OUT_DIGITS - 1);

  logic               in_transfer;
  logic               out_transfer;
  logic [  PTR_W-1:0] head;
  logic [  PTR_W-1:0] tail;
  logic [COUNT_W-1:0] count;
  logic [  TAG_W-1:0] queued_tag   [DEPTH];
  fmt_e               queued_fmt   [DEPTH];
  logic [ PREC_W-1:0] queued_prec  [DEPTH];
  fmt_e               in_fmt;
  fmt_e               head_fmt;
  logic [ PREC_W-1:0] head_prec;
  // The head operand's precision after the chapter's clamps.
  logic [ PREC_W-1:0] fix_decimals;
  logic [ PREC_W-1:0] sig_digits;
  // Digits of K that may be non-zero, from the top, for the head operand's format.
  int                 kept_limit;
  logic               excess_digit;
  logic               normal;
  int                 point;
  int                 exp_shown;

  assign in_transfer = in_valid_i & in_ready_o;
  assign out_transfer = out_valid_o & out_ready_i;
  // Reserved format code 3 acts as SCI.
  assign in_fmt = in_format_i > FMT_LAST_DEFINED ? FMT_SCI : fmt_e'(in_format_i);
  assign head_fmt = queued_fmt[head];
  assign head_prec = queued_prec[head];
  assign fix_decimals = head_prec > FIX_PREC_MAX ? FIX_PREC_MAX : head_prec;
  assign sig_digits = head_prec == '0 ? PREC_W'(1) : head_prec > SIG_PREC_MAX ? SIG_PREC_MAX
                      : head_prec;
  assign point = int'($signed(out_point_o));
  assign exp_shown = int'($signed(out_exp_o));
  // A normal result: not one of the fixed flagged results.
  assign normal = !(out_flags_o[FLAG_INVALID] || out_flags_o[FLAG_ZERO]
                    || out_flags_o[FLAG_OVERFLOW]);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (in_transfer) tail <= tail + PTR_W'(1);
      if (out_transfer) head <= head + PTR_W'(1);
      count <= count + COUNT_W'(in_transfer) - COUNT_W'(out_transfer);
    end
  end

  // The queue's payload needs no reset: an entry is read only after it was written.
  always_ff @(posedge clk_i) begin
    if (in_transfer) begin
      queued_tag[tail]  <= in_tag_i;
      queued_fmt[tail]  <= in_fmt;
      queued_prec[tail] <= in_prec_i;
    end
  end

  always_comb begin
    if (out_flags_o[FLAG_FALLBACK]) begin
      kept_limit = OUT_DIGITS;
    end else if (head_fmt == FMT_FIX) begin
      kept_limit = point + int'(fix_decimals);
    end else begin
      kept_limit = int'(sig_digits);
    end
    excess_digit = 1'b0;
    for (int i = 0; i < OUT_DIGITS; i++) begin
      if (i < OUT_DIGITS - kept_limit) begin
        excess_digit = excess_digit | (out_coef_o[DIGIT_W*i+:DIGIT_W] != DIGIT_ZERO);
      end
    end
  end

  a_result_has_operand :
  assert property (@(posedge clk_i) disable iff (rst_i) out_valid_o |-> count != '0);

  a_queue_bounded :
  assert property (@(posedge clk_i) disable iff (rst_i) count <= COUNT_W'(PIPE_CAPACITY));

  a_tag_in_order :
  assert property (@(posedge clk_i) disable iff (rst_i)
      out_valid_o && count != '0 |-> out_tag_o == queued_tag[head]);

  a_sci_point :
  assert property (@(posedge clk_i) disable iff (rst_i)
      out_valid_o && count != '0 && head_fmt == FMT_SCI |-> point == 1);

  a_eng_point_and_exponent :
  assert property (@(posedge clk_i) disable iff (rst_i)
      out_valid_o && count != '0 && head_fmt == FMT_ENG && normal |->
      point >= 1 && point <= ENG_POINT_MAX && exp_shown % ENG_GROUP == 0);

  a_fix_placement :
  assert property (@(posedge clk_i) disable iff (rst_i)
      out_valid_o && count != '0 && head_fmt == FMT_FIX && normal
      && !out_flags_o[FLAG_FALLBACK] |-> exp_shown == 0 && kept_limit >= 1
      && kept_limit <= OUT_DIGITS);

  a_fallback_is_sci :
  assert property (@(posedge clk_i) disable iff (rst_i)
      out_valid_o && out_flags_o[FLAG_FALLBACK] |-> point == 1);

  a_digits_within_precision :
  assert property (@(posedge clk_i) disable iff (rst_i)
      out_valid_o && count != '0 && normal |-> !excess_digit);

endmodule
