// pnorm_incr_if: stage C to its BCD incrementer. The digits, the mask of discarded digits
// and the increment in; the rounded digits and the carry out of the top digit out.
interface pnorm_incr_if #(
    parameter int DIGITS = 12
);
  import pnorm_pkg::*;

  logic [DIGIT_W*DIGITS-1:0] digits;
  logic [        DIGITS-1:0] skip;
  logic                      inc;
  logic [DIGIT_W*DIGITS-1:0] result;
  logic                      carry;

  // verilog_format: off  // one modport port per line
  modport stage(
      output digits,
      output skip,
      output inc,
      input result,
      input carry
  );

  modport unit(
      input digits,
      input skip,
      input inc,
      output result,
      output carry
  );

  modport monitor(
      input digits,
      input skip,
      input inc,
      input result,
      input carry
  );
  // verilog_format: on
endinterface
