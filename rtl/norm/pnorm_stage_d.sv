// pnorm_stage_d: renormalisation, ENG and FIX placement, late fallback, range checks and the
// flagged-result select for the operand in rank 4; loads rank 5, which drives the outputs.
module pnorm_stage_d
  import pnorm_pkg::*;
#(
    parameter int OUT_DIGITS = OUT_DIGITS_DEFAULT,
    parameter int EXP_W      = EXP_W_DEFAULT,
    parameter int EMIN       = EMIN_DEFAULT,
    parameter int EMAX       = EMAX_DEFAULT,
    parameter int TAG_W      = TAG_W_DEFAULT
) (
    input  logic                                      clk_i,
    input  logic                                      rst_i,
           pnorm_rnd_if.sink                          rnd_in,
    input  logic                                      out_ready_i,
    output logic                                      out_valid_o,
    output logic                                      out_sign_o,
    output logic             [DIGIT_W*OUT_DIGITS-1:0] out_coef_o,
    output logic             [             EXP_W-1:0] out_exp_o,
    output logic             [           POINT_W-1:0] out_point_o,
    output logic             [             TAG_W-1:0] out_tag_o,
    output logic             [            FLAG_W-1:0] out_flags_o
);

  localparam logic [DIGIT_W*OUT_DIGITS-1:0] COEF_NINES = {OUT_DIGITS{DIGIT_NINE}};
  localparam logic [POINT_W-1:0] POINT_ONE = POINT_W'(1);
  localparam logic [EXP_W-1:0] EXP_SATURATED = EXP_W'(EMAX);

  pnorm_renorm_if #(
      .OUT_DIGITS(OUT_DIGITS),
      .EXP_W     (EXP_W)
  ) renorm_bus ();

  pnorm_format_if #(.EXP_W(EXP_W)) format_bus ();
  pnorm_range_if #(.EXP_W(EXP_W)) range_bus ();

  pnorm_renorm #(
      .OUT_DIGITS(OUT_DIGITS),
      .EXP_W     (EXP_W)
  ) u_renorm (
      .renorm(renorm_bus.unit)
  );

  pnorm_format #(.EXP_W(EXP_W)) u_format (.format(format_bus.unit));

  pnorm_range #(
      .EXP_W(EXP_W),
      .EMIN (EMIN),
      .EMAX (EMAX)
  ) u_range (
      .range(range_bus.unit)
  );

  assign renorm_bus.digits = rnd_in.digits;
  assign renorm_bus.carry = rnd_in.carry;
  assign renorm_bus.exp_adj = rnd_in.exp_adj;

  assign format_bus.fmt = rnd_in.fmt;
  assign format_bus.nofit = rnd_in.nofit;
  assign format_bus.keep_full = rnd_in.keep_full;
  assign format_bus.carry = rnd_in.carry;
  assign format_bus.exp_adj = rnd_in.exp_adj;

  assign range_bus.exp_rounded = renorm_bus.exp_rounded;

  // The flagged results, first match wins: invalid, zero, vanished, overflow, underflow,
  // then the fallback or normal result. Every zero result is positive with P = 1, X = 0.
  logic                          sign_d;
  logic [DIGIT_W*OUT_DIGITS-1:0] coef_d;
  logic [             EXP_W-1:0] exp_d;
  logic [           POINT_W-1:0] point_d;
  logic [            FLAG_W-1:0] flags_d;

  always_comb begin
    sign_d  = 1'b0;
    coef_d  = '0;
    exp_d   = '0;
    point_d = POINT_ONE;
    flags_d = '0;
    if (rnd_in.bad) begin
      flags_d[FLAG_INVALID] = 1'b1;
    end else if (rnd_in.zero) begin
      flags_d[FLAG_ZERO] = 1'b1;
    end else if (rnd_in.vanished) begin
      flags_d[FLAG_ZERO]    = 1'b1;
      flags_d[FLAG_INEXACT] = 1'b1;
    end else if (range_bus.overflow) begin
      sign_d                 = rnd_in.sign;
      coef_d                 = COEF_NINES;
      exp_d                  = EXP_SATURATED;
      flags_d[FLAG_OVERFLOW] = 1'b1;
      flags_d[FLAG_INEXACT]  = 1'b1;
      flags_d[FLAG_FALLBACK] = format_bus.fallback;
    end else if (range_bus.underflow) begin
      flags_d[FLAG_UNDERFLOW] = 1'b1;
      flags_d[FLAG_INEXACT]   = 1'b1;
      flags_d[FLAG_ZERO]      = 1'b1;
    end else begin
      sign_d                 = rnd_in.sign;
      coef_d                 = renorm_bus.coef;
      exp_d                  = format_bus.exp_shown;
      point_d                = format_bus.point;
      flags_d[FLAG_INEXACT]  = rnd_in.inexact;
      flags_d[FLAG_FALLBACK] = format_bus.fallback;
    end
  end

  // Rank 5 is reset in full, so every output is known out of reset.
  logic take;

  assign rnd_in.ready = ~out_valid_o | out_ready_i;
  assign take = rnd_in.valid & rnd_in.ready;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      out_valid_o <= 1'b0;
      out_sign_o  <= 1'b0;
      out_coef_o  <= '0;
      out_exp_o   <= '0;
      out_point_o <= '0;
      out_tag_o   <= '0;
      out_flags_o <= '0;
    end else begin
      if (rnd_in.ready) begin
        out_valid_o <= rnd_in.valid;
      end
      if (take) begin
        out_sign_o  <= sign_d;
        out_coef_o  <= coef_d;
        out_exp_o   <= exp_d;
        out_point_o <= point_d;
        out_tag_o   <= rnd_in.tag;
        out_flags_o <= flags_d;
      end
    end
  end

endmodule
