// pundit_norm: top level of the decimal normalizer. Flat ports, the parameter range checks,
// the four stage interfaces and the five pipeline stages; every output is a rank 5 flop.
module pundit_norm
  import pnorm_pkg::*;
#(
    parameter int IN_DIGITS  = IN_DIGITS_DEFAULT,
    parameter int OUT_DIGITS = OUT_DIGITS_DEFAULT,
    parameter int EXP_W      = EXP_W_DEFAULT,
    parameter int EMIN       = EMIN_DEFAULT,
    parameter int EMAX       = EMAX_DEFAULT,
    parameter int TAG_W      = TAG_W_DEFAULT
) (
    input  logic                          clk_i,
    input  logic                          rst_i,
    input  logic                          in_valid_i,
    output logic                          in_ready_o,
    input  logic                          in_sign_i,
    input  logic [ DIGIT_W*IN_DIGITS-1:0] in_coef_i,
    input  logic [             EXP_W-1:0] in_exp_i,
    input  logic [             FMT_W-1:0] in_format_i,
    input  logic [            PREC_W-1:0] in_prec_i,
    input  logic [             RND_W-1:0] in_round_i,
    input  logic [             TAG_W-1:0] in_tag_i,
    output logic                          out_valid_o,
    input  logic                          out_ready_i,
    output logic                          out_sign_o,
    output logic [DIGIT_W*OUT_DIGITS-1:0] out_coef_o,
    output logic [             EXP_W-1:0] out_exp_o,
    output logic [           POINT_W-1:0] out_point_o,
    output logic [             TAG_W-1:0] out_tag_o,
    output logic [            FLAG_W-1:0] out_flags_o
);

  // Parameter ranges are the specification's; anything outside fails elaboration.
  if (IN_DIGITS < IN_DIGITS_MIN || IN_DIGITS > IN_DIGITS_MAX) begin : g_in_digits_range
    $fatal(
        1,
        "IN_DIGITS = %0d is outside the specification's range %0d..%0d",
        IN_DIGITS,
        IN_DIGITS_MIN,
        IN_DIGITS_MAX
    );
  end
  if (OUT_DIGITS < OUT_DIGITS_MIN || OUT_DIGITS > OUT_DIGITS_MAX) begin : g_out_digits_range
    $fatal(
        1,
        "OUT_DIGITS = %0d is outside the specification's range %0d..%0d",
        OUT_DIGITS,
        OUT_DIGITS_MIN,
        OUT_DIGITS_MAX
    );
  end
  if (EXP_W < EXP_W_MIN || EXP_W > EXP_W_MAX) begin : g_exp_w_range
    $fatal(
        1, "EXP_W = %0d is outside the specification's range %0d..%0d", EXP_W, EXP_W_MIN, EXP_W_MAX
    );
  end
  if (EMIN < emin_lowest(EXP_W) || EMIN > emin_highest(OUT_DIGITS)) begin : g_emin_range
    $fatal(
        1,
        "EMIN = %0d is outside the specification's range %0d..%0d",
        EMIN,
        emin_lowest(
            EXP_W
        ),
        emin_highest(
            OUT_DIGITS
        )
    );
  end
  if (EMAX < emax_lowest(OUT_DIGITS) || EMAX > emax_highest(EXP_W)) begin : g_emax_range
    $fatal(
        1,
        "EMAX = %0d is outside the specification's range %0d..%0d",
        EMAX,
        emax_lowest(
            OUT_DIGITS
        ),
        emax_highest(
            EXP_W
        )
    );
  end
  if (TAG_W < TAG_W_MIN || TAG_W > TAG_W_MAX) begin : g_tag_w_range
    $fatal(
        1, "TAG_W = %0d is outside the specification's range %0d..%0d", TAG_W, TAG_W_MIN, TAG_W_MAX
    );
  end

  pnorm_op_if #(
      .IN_DIGITS(IN_DIGITS),
      .EXP_W    (EXP_W),
      .TAG_W    (TAG_W)
  ) op_bus ();

  pnorm_lz_if #(
      .IN_DIGITS(IN_DIGITS),
      .EXP_W    (EXP_W),
      .TAG_W    (TAG_W)
  ) lz_bus ();

  pnorm_sh_if #(
      .OUT_DIGITS(OUT_DIGITS),
      .EXP_W     (EXP_W),
      .TAG_W     (TAG_W)
  ) sh_bus ();

  pnorm_rnd_if #(
      .OUT_DIGITS(OUT_DIGITS),
      .EXP_W     (EXP_W),
      .TAG_W     (TAG_W)
  ) rnd_bus ();

  pnorm_input #(
      .IN_DIGITS(IN_DIGITS),
      .EXP_W    (EXP_W),
      .TAG_W    (TAG_W)
  ) u_input (
      .clk_i      (clk_i),
      .rst_i      (rst_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_sign_i  (in_sign_i),
      .in_coef_i  (in_coef_i),
      .in_exp_i   (in_exp_i),
      .in_format_i(in_format_i),
      .in_prec_i  (in_prec_i),
      .in_round_i (in_round_i),
      .in_tag_i   (in_tag_i),
      .op_out     (op_bus.source)
  );

  pnorm_stage_a #(
      .IN_DIGITS(IN_DIGITS),
      .EXP_W    (EXP_W),
      .TAG_W    (TAG_W)
  ) u_stage_a (
      .clk_i (clk_i),
      .rst_i (rst_i),
      .op_in (op_bus.sink),
      .lz_out(lz_bus.source)
  );

  pnorm_stage_b #(
      .IN_DIGITS (IN_DIGITS),
      .OUT_DIGITS(OUT_DIGITS),
      .EXP_W     (EXP_W),
      .TAG_W     (TAG_W)
  ) u_stage_b (
      .clk_i (clk_i),
      .rst_i (rst_i),
      .lz_in (lz_bus.sink),
      .sh_out(sh_bus.source)
  );

  pnorm_stage_c #(
      .OUT_DIGITS(OUT_DIGITS),
      .EXP_W     (EXP_W),
      .TAG_W     (TAG_W)
  ) u_stage_c (
      .clk_i  (clk_i),
      .rst_i  (rst_i),
      .sh_in  (sh_bus.sink),
      .rnd_out(rnd_bus.source)
  );

  pnorm_stage_d #(
      .OUT_DIGITS(OUT_DIGITS),
      .EXP_W     (EXP_W),
      .EMIN      (EMIN),
      .EMAX      (EMAX),
      .TAG_W     (TAG_W)
  ) u_stage_d (
      .clk_i      (clk_i),
      .rst_i      (rst_i),
      .rnd_in     (rnd_bus.sink),
      .out_ready_i(out_ready_i),
      .out_valid_o(out_valid_o),
      .out_sign_o (out_sign_o),
      .out_coef_o (out_coef_o),
      .out_exp_o  (out_exp_o),
      .out_point_o(out_point_o),
      .out_tag_o  (out_tag_o),
      .out_flags_o(out_flags_o)
  );

endmodule
