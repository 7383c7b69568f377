// pnorm_rnd_if: rank 4 to stage D. The rounded digits with the incrementer's carry out,
// the inexact and vanished results, and what stage D needs to place and check them.
interface pnorm_rnd_if #(
    parameter int OUT_DIGITS = 12,
    parameter int EXP_W = 10,
    parameter int TAG_W = 8
);
  import pnorm_pkg::*;

  localparam int XEXP_W = EXP_W + EXP_GUARD_W;

  logic                          valid;
  logic                          ready;
  logic                          sign;
  logic [DIGIT_W*OUT_DIGITS-1:0] digits;
  logic                          carry;
  logic                          inexact;
  logic                          vanished;
  logic                          keep_full;
  logic [            XEXP_W-1:0] exp_adj;
  fmt_e                          fmt;
  logic [             TAG_W-1:0] tag;
  logic                          bad;
  logic                          zero;
  logic                          nofit;

  modport source(
      output valid,
      input ready,
      output sign,
      output digits,
      output carry,
      output inexact,
      output vanished,
      output keep_full,
      output exp_adj,
      output fmt,
      output tag,
      output bad,
      output zero,
      output nofit
  );

  modport sink(
      input valid,
      output ready,
      input sign,
      input digits,
      input carry,
      input inexact,
      input vanished,
      input keep_full,
      input exp_adj,
      input fmt,
      input tag,
      input bad,
      input zero,
      input nofit
  );

  modport monitor(
      input valid,
      input ready,
      input sign,
      input digits,
      input carry,
      input inexact,
      input vanished,
      input keep_full,
      input exp_adj,
      input fmt,
      input tag,
      input bad,
      input zero,
      input nofit
  );
endinterface
