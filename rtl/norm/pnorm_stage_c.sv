// pnorm_stage_c: round digit and sticky at the kept position, the rounding decision and the
// BCD increment, for the operand in rank 3; loads rank 4.
module pnorm_stage_c
  import pnorm_pkg::*;
#(
    parameter int OUT_DIGITS = OUT_DIGITS_DEFAULT,
    parameter int EXP_W      = EXP_W_DEFAULT,
    parameter int TAG_W      = TAG_W_DEFAULT
) (
    input logic clk_i,
    input logic rst_i,
    pnorm_sh_if.sink sh_in,
    pnorm_rnd_if.source rnd_out
);

  localparam int KEEP_W = $clog2(OUT_DIGITS + 1);
  localparam logic [KEEP_W-1:0] KEEP_FULL = KEEP_W'(OUT_DIGITS);
  localparam logic [KEEP_W-1:0] KEEP_NONE = '0;

  pnorm_round_if #(.OUT_DIGITS(OUT_DIGITS)) round_bus ();
  pnorm_incr_if #(.DIGITS(OUT_DIGITS)) incr_bus ();

  pnorm_round #(.OUT_DIGITS(OUT_DIGITS)) u_round (.round(round_bus.unit));

  pnorm_incr #(.DIGITS(OUT_DIGITS)) u_incr (.incr(incr_bus.unit));

  assign round_bus.window = sh_in.window;
  assign round_bus.round_digit = sh_in.round_digit;
  assign round_bus.sticky = sh_in.sticky;
  assign round_bus.keep = sh_in.keep;
  assign round_bus.below = sh_in.below;
  assign round_bus.sign = sh_in.sign;
  assign round_bus.rnd = sh_in.rnd;

  assign incr_bus.digits = sh_in.window;
  assign incr_bus.skip = round_bus.skip;
  assign incr_bus.inc = round_bus.round_up;

  // Rank 4: valid moves with its own ready, the payload loads on a transfer.
  logic valid_q;
  logic take;

  assign sh_in.ready = ~valid_q | rnd_out.ready;
  assign take = sh_in.valid & sh_in.ready;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q <= 1'b0;
    end else if (sh_in.ready) begin
      valid_q <= sh_in.valid;
    end
  end

  localparam int XEXP_W = EXP_W + EXP_GUARD_W;

  typedef struct packed {
    logic                          sign;
    logic [DIGIT_W*OUT_DIGITS-1:0] digits;
    logic                          carry;
    logic                          inexact;
    logic                          vanished;
    logic                          keep_full;
    logic [XEXP_W-1:0]             exp_adj;
    fmt_e                          fmt;
    logic [TAG_W-1:0]              tag;
    logic                          bad;
    logic                          zero;
    logic                          nofit;
  } rank_t;

  rank_t rank_q;

  always_ff @(posedge clk_i) begin
    if (take) begin
      rank_q <= '{
          sign: sh_in.sign,
          digits: incr_bus.result,
          carry: incr_bus.carry,
          inexact: round_bus.inexact,
          vanished: (sh_in.keep == KEEP_NONE) & ~round_bus.round_up,
          keep_full: sh_in.keep == KEEP_FULL,
          exp_adj: sh_in.exp_adj,
          fmt: sh_in.fmt,
          tag: sh_in.tag,
          bad: sh_in.bad,
          zero: sh_in.zero,
          nofit: sh_in.nofit
      };
    end
  end

  assign rnd_out.sign      = rank_q.sign;
  assign rnd_out.digits    = rank_q.digits;
  assign rnd_out.carry     = rank_q.carry;
  assign rnd_out.inexact   = rank_q.inexact;
  assign rnd_out.vanished  = rank_q.vanished;
  assign rnd_out.keep_full = rank_q.keep_full;
  assign rnd_out.exp_adj   = rank_q.exp_adj;
  assign rnd_out.fmt       = rank_q.fmt;
  assign rnd_out.tag       = rank_q.tag;
  assign rnd_out.bad       = rank_q.bad;
  assign rnd_out.zero      = rank_q.zero;
  assign rnd_out.nofit     = rank_q.nofit;
  assign rnd_out.valid     = valid_q;

endmodule
