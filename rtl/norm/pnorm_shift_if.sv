// pnorm_shift_if: stage B to its digit shifter. The coefficient and the shift amount in;
// the normalized window, the round digit after it and the sticky bit of the rest out.
interface pnorm_shift_if #(
    parameter int IN_DIGITS  = 24,
    parameter int OUT_DIGITS = 12
);
  import pnorm_pkg::*;

  localparam int LZC_W = $clog2(IN_DIGITS + 1);

  logic [ DIGIT_W*IN_DIGITS-1:0] coef;
  logic [             LZC_W-1:0] amount;
  logic [DIGIT_W*OUT_DIGITS-1:0] window;
  logic [           DIGIT_W-1:0] round_digit;
  logic                          sticky;

  // verilog_format: off  // one modport port per line
  modport stage(
      output coef,
      output amount,
      input window,
      input round_digit,
      input sticky
  );

  modport unit(
      input coef,
      input amount,
      output window,
      output round_digit,
      output sticky
  );

  modport monitor(
      input coef,
      input amount,
      input window,
      input round_digit,
      input sticky
  );
  // verilog_format: on
endinterface
