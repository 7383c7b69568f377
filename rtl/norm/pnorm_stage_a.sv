// pnorm_stage_a: BCD check, zero test, leading-zero count and the format and mode decode
// of the operand in rank 1; loads rank 2.
module pnorm_stage_a
  import pnorm_pkg::*;
#(
    parameter int IN_DIGITS = IN_DIGITS_DEFAULT,
    parameter int EXP_W     = EXP_W_DEFAULT,
    parameter int TAG_W     = TAG_W_DEFAULT
) (
    input logic clk_i,
    input logic rst_i,
    pnorm_op_if.sink op_in,
    pnorm_lz_if.source lz_out
);

  pnorm_lzc_if #(.DIGITS(IN_DIGITS)) lzc_bus ();

  pnorm_lzc #(.DIGITS(IN_DIGITS)) u_lzc (.lzc(lzc_bus.unit));

  assign lzc_bus.coef = op_in.coef;

  // A nibble over 9: bit 3 set together with bit 2 or bit 1.
  logic [IN_DIGITS-1:0] digit_bad;

  for (genvar position = 0; position < IN_DIGITS; position++) begin : g_check
    assign digit_bad[position] = op_in.coef[DIGIT_W*position+:DIGIT_W] > DIGIT_BCD_MAX;
  end

  // Reserved codes take the defined meaning the specification gives them.
  fmt_e fmt_decoded;
  rnd_e rnd_decoded;

  always_comb begin
    if (op_in.fmt_code > FMT_LAST_DEFINED) begin
      fmt_decoded = FMT_SCI;
    end else begin
      fmt_decoded = fmt_e'(op_in.fmt_code);
    end
    if (op_in.rnd_code > RND_LAST_DEFINED) begin
      rnd_decoded = RND_HALF_UP;
    end else begin
      rnd_decoded = rnd_e'(op_in.rnd_code);
    end
  end

  // Rank 2: valid moves with its own ready, the payload loads on a transfer.
  logic valid_q;
  logic take;

  assign op_in.ready = ~valid_q | lz_out.ready;
  assign take = op_in.valid & op_in.ready;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q <= 1'b0;
    end else if (op_in.ready) begin
      valid_q <= op_in.valid;
    end
  end

  localparam int LZC_W = $clog2(IN_DIGITS + 1);

  typedef struct packed {
    logic                         sign;
    logic [DIGIT_W*IN_DIGITS-1:0] coef;
    logic [EXP_W-1:0]             exp;
    fmt_e                         fmt;
    logic [PREC_W-1:0]            prec;
    rnd_e                         rnd;
    logic [TAG_W-1:0]             tag;
    logic                         bad;
    logic                         zero;
    logic [LZC_W-1:0]             lzc;
  } rank_t;

  rank_t rank_q;

  always_ff @(posedge clk_i) begin
    if (take) begin
      rank_q <= '{
          sign: op_in.sign,
          coef: op_in.coef,
          exp: op_in.exp,
          fmt: fmt_decoded,
          prec: op_in.prec,
          rnd: rnd_decoded,
          tag: op_in.tag,
          bad: |digit_bad,
          zero: lzc_bus.zero,
          lzc: lzc_bus.count
      };
    end
  end

  assign lz_out.sign  = rank_q.sign;
  assign lz_out.coef  = rank_q.coef;
  assign lz_out.exp   = rank_q.exp;
  assign lz_out.fmt   = rank_q.fmt;
  assign lz_out.prec  = rank_q.prec;
  assign lz_out.rnd   = rank_q.rnd;
  assign lz_out.tag   = rank_q.tag;
  assign lz_out.bad   = rank_q.bad;
  assign lz_out.zero  = rank_q.zero;
  assign lz_out.lzc   = rank_q.lzc;
  assign lz_out.valid = valid_q;

endmodule
