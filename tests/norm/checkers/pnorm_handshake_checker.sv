// pnorm_handshake_checker: stream rules at pundit_norm's ports. A presented result stays
// valid and unchanged until taken, reset empties the block and zeroes its outputs, and
// in_ready_o is high exactly when fewer than the block's capacity of operands are inside.
module pnorm_handshake_checker #(
    parameter int OUT_DIGITS = pnorm_pkg::OUT_DIGITS_DEFAULT,
    parameter int EXP_W      = pnorm_pkg::EXP_W_DEFAULT,
    parameter int TAG_W      = pnorm_pkg::TAG_W_DEFAULT
) (
    input logic                                     clk_i,
    input logic                                     rst_i,
    input logic                                     in_valid_i,
    input logic                                     in_ready_o,
    input logic                                     out_valid_o,
    input logic                                     out_ready_i,
    input logic                                     out_sign_o,
    input logic [pnorm_pkg::DIGIT_W*OUT_DIGITS-1:0] out_coef_o,
    input logic [                        EXP_W-1:0] out_exp_o,
    input logic [           pnorm_pkg::POINT_W-1:0] out_point_o,
    input logic [                        TAG_W-1:0] out_tag_o,
    input logic [            pnorm_pkg::FLAG_W-1:0] out_flags_o
);

  import pnorm_pkg::*;

  localparam int OCCUPANCY_W = $clog2(PIPE_CAPACITY + 2);

  logic                   in_transfer;
  logic                   out_transfer;
  // Operands accepted and not yet delivered; out of reset for at least one edge.
  logic [OCCUPANCY_W-1:0] occupancy;
  logic                   live;

  assign in_transfer  = in_valid_i & in_ready_o;
  assign out_transfer = out_valid_o & out_ready_i;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      occupancy <= '0;
      live      <= 1'b0;
    end else begin
      occupancy <= occupancy + OCCUPANCY_W'(in_transfer) - OCCUPANCY_W'(out_transfer);
      live      <= 1'b1;
    end
  end

  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (rst_i)
      out_valid_o && !out_ready_i |=> out_valid_o);

  a_out_fields_stable :
  assert property (@(posedge clk_i) disable iff (rst_i) out_valid_o && !out_ready_i |=> $stable(
      out_sign_o
  ) && $stable(
      out_coef_o
  ) && $stable(
      out_exp_o
  ) && $stable(
      out_point_o
  ) && $stable(
      out_tag_o
  ) && $stable(
      out_flags_o
  ));

  // Rank 5 is reset in full and in_ready_o is low until the first edge with rst_i low.
  a_reset_empties :
  assert property (@(posedge clk_i)
      rst_i |=> !out_valid_o && !in_ready_o && !out_sign_o && out_coef_o == '0
      && out_exp_o == '0 && out_point_o == '0 && out_tag_o == '0 && out_flags_o == '0);

  a_in_ready_rises_after_reset :
  assert property (@(posedge clk_i) disable iff (rst_i) !live |-> !in_ready_o);

  // The skid entry fills only with every rank full, so it is full exactly at capacity.
  a_in_ready_is_not_full :
  assert property (@(posedge clk_i) disable iff (rst_i)
      live |-> in_ready_o == (occupancy < OCCUPANCY_W'(PIPE_CAPACITY)));

  a_capacity :
  assert property (@(posedge clk_i) disable iff (rst_i) occupancy <= OCCUPANCY_W'(PIPE_CAPACITY));

  a_no_result_without_operand :
  assert property (@(posedge clk_i) disable iff (rst_i) out_valid_o |-> occupancy != '0);

endmodule
