// pnorm_round_if: stage C to its rounding decision. The window, round digit, sticky bit,
// kept count, sign and mode in; the mask of discarded digits, round-up and inexact out.
interface pnorm_round_if #(
    parameter int OUT_DIGITS = 12
);
  import pnorm_pkg::*;

  localparam int KEEP_W = $clog2(OUT_DIGITS + 1);

  logic [DIGIT_W*OUT_DIGITS-1:0] window;
  logic [           DIGIT_W-1:0] round_digit;
  logic                          sticky;
  logic [            KEEP_W-1:0] keep;
  logic                          below;
  logic                          sign;
  rnd_e                          rnd;
  logic [        OUT_DIGITS-1:0] skip;
  logic                          round_up;
  logic                          inexact;

  // verilog_format: off  // one modport port per line
  modport stage(
      output window,
      output round_digit,
      output sticky,
      output keep,
      output below,
      output sign,
      output rnd,
      input skip,
      input round_up,
      input inexact
  );

  modport unit(
      input window,
      input round_digit,
      input sticky,
      input keep,
      input below,
      input sign,
      input rnd,
      output skip,
      output round_up,
      output inexact
  );

  modport monitor(
      input window,
      input round_digit,
      input sticky,
      input keep,
      input below,
      input sign,
      input rnd,
      input skip,
      input round_up,
      input inexact
  );
  // verilog_format: on
endinterface
