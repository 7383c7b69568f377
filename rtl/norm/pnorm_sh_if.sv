// pnorm_sh_if: rank 3 to stage C. The normalized window with its round digit and sticky
// bit, the rounding position and the exponent before rounding.
interface pnorm_sh_if #(
    parameter int OUT_DIGITS = 12,
    parameter int EXP_W = 10,
    parameter int TAG_W = 8
);
  import pnorm_pkg::*;

  localparam int KEEP_W = $clog2(OUT_DIGITS + 1);
  localparam int XEXP_W = EXP_W + EXP_GUARD_W;

  logic                          valid;
  logic                          ready;
  logic                          sign;
  logic [DIGIT_W*OUT_DIGITS-1:0] window;
  logic [           DIGIT_W-1:0] round_digit;
  logic                          sticky;
  logic [            KEEP_W-1:0] keep;
  logic                          below;
  logic [            XEXP_W-1:0] exp_adj;
  fmt_e                          fmt;
  rnd_e                          rnd;
  logic [             TAG_W-1:0] tag;
  logic                          bad;
  logic                          zero;
  logic                          nofit;

  modport source(
      output valid,
      input ready,
      output sign,
      output window,
      output round_digit,
      output sticky,
      output keep,
      output below,
      output exp_adj,
      output fmt,
      output rnd,
      output tag,
      output bad,
      output zero,
      output nofit
  );

  modport sink(
      input valid,
      output ready,
      input sign,
      input window,
      input round_digit,
      input sticky,
      input keep,
      input below,
      input exp_adj,
      input fmt,
      input rnd,
      input tag,
      input bad,
      input zero,
      input nofit
  );

  modport monitor(
      input valid,
      input ready,
      input sign,
      input window,
      input round_digit,
      input sticky,
      input keep,
      input below,
      input exp_adj,
      input fmt,
      input rnd,
      input tag,
      input bad,
      input zero,
      input nofit
  );
endinterface
