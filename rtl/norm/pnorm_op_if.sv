// pnorm_op_if: rank 1 to stage A. The operand as accepted at the input port, codes not yet
// decoded. valid and the payload come from rank 1; ready says stage A's rank can take it.
interface pnorm_op_if #(
    parameter int IN_DIGITS = 24,
    parameter int EXP_W = 10,
    parameter int TAG_W = 8
);
  import pnorm_pkg::*;

  logic                         valid;
  logic                         ready;
  logic                         sign;
  logic [DIGIT_W*IN_DIGITS-1:0] coef;
  logic [            EXP_W-1:0] exp;
  logic [            FMT_W-1:0] fmt_code;
  logic [           PREC_W-1:0] prec;
  logic [            RND_W-1:0] rnd_code;
  logic [            TAG_W-1:0] tag;

  modport source(
      output valid,
      input ready,
      output sign,
      output coef,
      output exp,
      output fmt_code,
      output prec,
      output rnd_code,
      output tag
  );

  modport sink(
      input valid,
      output ready,
      input sign,
      input coef,
      input exp,
      input fmt_code,
      input prec,
      input rnd_code,
      input tag
  );

  modport monitor(
      input valid,
      input ready,
      input sign,
      input coef,
      input exp,
      input fmt_code,
      input prec,
      input rnd_code,
      input tag
  );
endinterface
