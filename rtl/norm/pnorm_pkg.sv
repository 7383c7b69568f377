// pnorm_pkg: parameter ranges, field widths, encodings and flag positions shared by every
// pundit_norm unit and by its testbench. The specification chapter on pundit_norm is the
// reference for every value here.
package pnorm_pkg;

  // Parameter ranges and defaults. EMIN and EMAX ranges also depend on EXP_W and
  // OUT_DIGITS; the top level checks them with the functions below.
  localparam int IN_DIGITS_MIN = 4;
  localparam int IN_DIGITS_MAX = 32;
  localparam int IN_DIGITS_DEFAULT = 24;
  localparam int OUT_DIGITS_MIN = 3;
  localparam int OUT_DIGITS_MAX = 16;
  localparam int OUT_DIGITS_DEFAULT = 12;
  localparam int EXP_W_MIN = 6;
  localparam int EXP_W_MAX = 16;
  localparam int EXP_W_DEFAULT = 10;
  localparam int EMIN_DEFAULT = -99;
  localparam int EMAX_DEFAULT = 99;
  localparam int TAG_W_MIN = 1;
  localparam int TAG_W_MAX = 32;
  localparam int TAG_W_DEFAULT = 8;

  // Field widths.
  localparam int DIGIT_W = 4;
  localparam int PREC_W = 5;
  localparam int FMT_W = 2;
  localparam int RND_W = 3;
  localparam int POINT_W = 6;
  localparam int FLAG_W = 6;
  // Internal exponents carry two guard bits over EXP_W: the input exponent plus up to
  // IN_DIGITS - 1 digits of adjustment, the rounding carry and the FIX decimals.
  localparam int EXP_GUARD_W = 2;

  // Digit values the datapath compares against.
  localparam logic [DIGIT_W-1:0] DIGIT_ZERO = 4'd0;
  localparam logic [DIGIT_W-1:0] DIGIT_ONE = 4'd1;
  localparam logic [DIGIT_W-1:0] DIGIT_HALF = 4'd5;
  localparam logic [DIGIT_W-1:0] DIGIT_NINE = 4'd9;
  localparam logic [DIGIT_W-1:0] DIGIT_BCD_MAX = 4'd9;

  // ENG exponents are multiples of this.
  localparam int ENG_GROUP = 3;

  // Handshake figures: clocks from the accepting edge to out_valid_o, and the most
  // operands held at once (five pipeline ranks and the input skid entry).
  localparam int PIPE_LATENCY = 4;
  localparam int PIPE_CAPACITY = 6;

  // Output format. Input code 3 is reserved and acts as FMT_SCI.
  typedef enum logic [FMT_W-1:0] {
    FMT_SCI = 2'd0,
    FMT_ENG = 2'd1,
    FMT_FIX = 2'd2
  } fmt_e;
  localparam logic [FMT_W-1:0] FMT_LAST_DEFINED = 2'd2;

  // Rounding modes, named after Python decimal's. Input codes 5..7 are reserved and act
  // as RND_HALF_UP.
  typedef enum logic [RND_W-1:0] {
    RND_HALF_UP   = 3'd0,
    RND_HALF_EVEN = 3'd1,
    RND_DOWN      = 3'd2,
    RND_CEILING   = 3'd3,
    RND_FLOOR     = 3'd4
  } rnd_e;
  localparam logic [RND_W-1:0] RND_LAST_DEFINED = 3'd4;

  // Bit positions in out_flags_o.
  localparam int FLAG_INEXACT = 0;
  localparam int FLAG_OVERFLOW = 1;
  localparam int FLAG_UNDERFLOW = 2;
  localparam int FLAG_INVALID = 3;
  localparam int FLAG_ZERO = 4;
  localparam int FLAG_FALLBACK = 5;

  // Legal exponent limits: ENG may present EMIN - 2 in EXP_W bits, and every FIX result
  // that fits stays inside EMIN..EMAX.
  function automatic int emin_lowest(input int exp_w);
    return 2 - (2 ** (exp_w - 1));
  endfunction

  function automatic int emin_highest(input int out_digits);
    return 1 - out_digits;
  endfunction

  function automatic int emax_lowest(input int out_digits);
    return out_digits - 1;
  endfunction

  function automatic int emax_highest(input int exp_w);
    return (2 ** (exp_w - 1)) - 1;
  endfunction

endpackage
