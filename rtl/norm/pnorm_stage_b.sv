// pnorm_stage_b: digit shift to the leading digit, the rounding position and the exponent
// before rounding, for the operand in rank 2; loads rank 3.
module pnorm_stage_b
  import pnorm_pkg::*;
#(
    parameter int IN_DIGITS  = IN_DIGITS_DEFAULT,
    parameter int OUT_DIGITS = OUT_DIGITS_DEFAULT,
    parameter int EXP_W      = EXP_W_DEFAULT,
    parameter int TAG_W      = TAG_W_DEFAULT
) (
    input logic clk_i,
    input logic rst_i,
    pnorm_lz_if.sink lz_in,
    pnorm_sh_if.source sh_out
);

  pnorm_shift_if #(
      .IN_DIGITS (IN_DIGITS),
      .OUT_DIGITS(OUT_DIGITS)
  ) shift_bus ();

  pnorm_plan_if #(
      .IN_DIGITS (IN_DIGITS),
      .OUT_DIGITS(OUT_DIGITS),
      .EXP_W     (EXP_W)
  ) plan_bus ();

  pnorm_shift #(
      .IN_DIGITS (IN_DIGITS),
      .OUT_DIGITS(OUT_DIGITS)
  ) u_shift (
      .shift(shift_bus.unit)
  );

  pnorm_plan #(
      .IN_DIGITS (IN_DIGITS),
      .OUT_DIGITS(OUT_DIGITS),
      .EXP_W     (EXP_W)
  ) u_plan (
      .plan(plan_bus.unit)
  );

  assign shift_bus.coef = lz_in.coef;
  assign shift_bus.amount = lz_in.lzc;
  assign plan_bus.exp = lz_in.exp;
  assign plan_bus.lzc = lz_in.lzc;
  assign plan_bus.fmt = lz_in.fmt;
  assign plan_bus.prec = lz_in.prec;

  // Rank 3: valid moves with its own ready, the payload loads on a transfer.
  logic valid_q;
  logic take;

  assign lz_in.ready = ~valid_q | sh_out.ready;
  assign take = lz_in.valid & lz_in.ready;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q <= 1'b0;
    end else if (lz_in.ready) begin
      valid_q <= lz_in.valid;
    end
  end

  localparam int KEEP_W = $clog2(OUT_DIGITS + 1);
  localparam int XEXP_W = EXP_W + EXP_GUARD_W;

  typedef struct packed {
    logic                          sign;
    logic [DIGIT_W*OUT_DIGITS-1:0] window;
    logic [DIGIT_W-1:0]            round_digit;
    logic                          sticky;
    logic [KEEP_W-1:0]             keep;
    logic                          below;
    logic [XEXP_W-1:0]             exp_adj;
    fmt_e                          fmt;
    rnd_e                          rnd;
    logic [TAG_W-1:0]              tag;
    logic                          bad;
    logic                          zero;
    logic                          nofit;
  } rank_t;

  rank_t rank_q;

  always_ff @(posedge clk_i) begin
    if (take) begin
      rank_q <= '{
          sign: lz_in.sign,
          window: shift_bus.window,
          round_digit: shift_bus.round_digit,
          sticky: shift_bus.sticky,
          keep: plan_bus.keep,
          below: plan_bus.below,
          exp_adj: plan_bus.exp_adj,
          fmt: lz_in.fmt,
          rnd: lz_in.rnd,
          tag: lz_in.tag,
          bad: lz_in.bad,
          zero: lz_in.zero,
          nofit: plan_bus.nofit
      };
    end
  end

  assign sh_out.sign        = rank_q.sign;
  assign sh_out.window      = rank_q.window;
  assign sh_out.round_digit = rank_q.round_digit;
  assign sh_out.sticky      = rank_q.sticky;
  assign sh_out.keep        = rank_q.keep;
  assign sh_out.below       = rank_q.below;
  assign sh_out.exp_adj     = rank_q.exp_adj;
  assign sh_out.fmt         = rank_q.fmt;
  assign sh_out.rnd         = rank_q.rnd;
  assign sh_out.tag         = rank_q.tag;
  assign sh_out.bad         = rank_q.bad;
  assign sh_out.zero        = rank_q.zero;
  assign sh_out.nofit       = rank_q.nofit;
  assign sh_out.valid       = valid_q;

endmodule
