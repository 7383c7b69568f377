// pnorm_lz_if: rank 2 to stage B. The operand with its BCD check, zero test and
// leading-zero count, format and rounding codes decoded.
interface pnorm_lz_if #(
    parameter int IN_DIGITS = 24,
    parameter int EXP_W = 10,
    parameter int TAG_W = 8
);
  import pnorm_pkg::*;

  localparam int LZC_W = $clog2(IN_DIGITS + 1);

  logic                         valid;
  logic                         ready;
  logic                         sign;
  logic [DIGIT_W*IN_DIGITS-1:0] coef;
  logic [            EXP_W-1:0] exp;
  fmt_e                         fmt;
  logic [           PREC_W-1:0] prec;
  rnd_e                         rnd;
  logic [            TAG_W-1:0] tag;
  logic                         bad;
  logic                         zero;
  logic [            LZC_W-1:0] lzc;

  modport source(
      output valid,
      input ready,
      output sign,
      output coef,
      output exp,
      output fmt,
      output prec,
      output rnd,
      output tag,
      output bad,
      output zero,
      output lzc
  );

  modport sink(
      input valid,
      output ready,
      input sign,
      input coef,
      input exp,
      input fmt,
      input prec,
      input rnd,
      input tag,
      input bad,
      input zero,
      input lzc
  );

  modport monitor(
      input valid,
      input ready,
      input sign,
      input coef,
      input exp,
      input fmt,
      input prec,
      input rnd,
      input tag,
      input bad,
      input zero,
      input lzc
  );
endinterface
