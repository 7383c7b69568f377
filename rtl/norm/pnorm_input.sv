// pnorm_input: rank 1 and the input skid entry. in_ready_o is a flop that says the skid
// entry will be empty, so an operand offered while rank 1 is held is never lost.
module pnorm_input
  import pnorm_pkg::*;
#(
    parameter int IN_DIGITS = IN_DIGITS_DEFAULT,
    parameter int EXP_W     = EXP_W_DEFAULT,
    parameter int TAG_W     = TAG_W_DEFAULT
) (
    input  logic                                      clk_i,
    input  logic                                      rst_i,
    input  logic                                      in_valid_i,
    output logic                                      in_ready_o,
    input  logic                                      in_sign_i,
    input  logic              [DIGIT_W*IN_DIGITS-1:0] in_coef_i,
    input  logic              [            EXP_W-1:0] in_exp_i,
    input  logic              [            FMT_W-1:0] in_format_i,
    input  logic              [           PREC_W-1:0] in_prec_i,
    input  logic              [            RND_W-1:0] in_round_i,
    input  logic              [            TAG_W-1:0] in_tag_i,
           pnorm_op_if.source                         op_out
);

  typedef struct packed {
    logic                         sign;
    logic [DIGIT_W*IN_DIGITS-1:0] coef;
    logic [EXP_W-1:0]             exp;
    logic [FMT_W-1:0]             fmt_code;
    logic [PREC_W-1:0]            prec;
    logic [RND_W-1:0]             rnd_code;
    logic [TAG_W-1:0]             tag;
  } operand_t;

  operand_t offered;
  operand_t rank_q;
  operand_t skid_q;
  logic     rank_valid_q;
  logic     skid_valid_q;
  logic     skid_valid_d;
  logic     rank_ready;
  logic     accept;

  assign offered = '{
          sign: in_sign_i,
          coef: in_coef_i,
          exp: in_exp_i,
          fmt_code: in_format_i,
          prec: in_prec_i,
          rnd_code: in_round_i,
          tag: in_tag_i
      };

  assign rank_ready = ~rank_valid_q | op_out.ready;
  assign accept = in_valid_i & in_ready_o;

  // in_ready_o is low whenever the skid entry is full, so an accepted operand always finds
  // room: in rank 1 if it moves, else in the skid entry.
  always_comb begin
    skid_valid_d = skid_valid_q;
    if (rank_ready) begin
      skid_valid_d = 1'b0;
    end else if (accept) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rank_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_o   <= 1'b0;
    end else begin
      if (rank_ready) begin
        rank_valid_q <= skid_valid_q | accept;
      end
      skid_valid_q <= skid_valid_d;
      in_ready_o   <= ~skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rank_ready) begin
      if (skid_valid_q) begin
        rank_q <= skid_q;
      end else if (accept) begin
        rank_q <= offered;
      end
    end
    if (!rank_ready && accept) begin
      skid_q <= offered;
    end
  end

  assign op_out.valid    = rank_valid_q;
  assign op_out.sign     = rank_q.sign;
  assign op_out.coef     = rank_q.coef;
  assign op_out.exp      = rank_q.exp;
  assign op_out.fmt_code = rank_q.fmt_code;
  assign op_out.prec     = rank_q.prec;
  assign op_out.rnd_code = rank_q.rnd_code;
  assign op_out.tag      = rank_q.tag;

endmodule
