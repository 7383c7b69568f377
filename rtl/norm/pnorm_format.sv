// pnorm_format: the late FIX fallback and the point position P and exponent X of SCI, ENG
// and FIX. The ENG residue comes from the exponent before rounding, beside the increment.
module pnorm_format
  import pnorm_pkg::*;
#(
    parameter int EXP_W = EXP_W_DEFAULT
) (
    pnorm_format_if.unit format
);

  localparam int XEXP_W = EXP_W + EXP_GUARD_W;
  // The exponent, sign-extended to whole base-4 digits: 4 = 1 mod 3, so the residue is
  // the sum of the digits' residues, reduced in a tree.
  localparam int PAIR_W = (XEXP_W + 1) / 2;
  localparam int LEVELS = $clog2(PAIR_W);
  localparam logic [1:0] RESIDUE_TOP = 2'(ENG_GROUP - 1);
  localparam logic [POINT_W-1:0] POINT_ONE = POINT_W'(1);

  typedef logic [1:0] residue_t;

  function automatic residue_t residue_add(input residue_t left, input residue_t right);
    logic [2:0] sum;
    sum = {1'b0, left} + {1'b0, right};
    return (sum >= 3'(ENG_GROUP)) ? 2'(sum - 3'(ENG_GROUP)) : sum[1:0];
  endfunction

  logic [2*PAIR_W-1:0] exp_even;

  assign exp_even = (2 * PAIR_W)'(signed'(format.exp_adj));

  // Level k holds ceil(PAIR_W / 2^k) partial residues; level 0 is one per base-4 digit. The
  // top digit's upper bit weighs -2 (= 1 mod 3) in two's complement, the others 2.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODES = (PAIR_W + (1 << level) - 1) >> level;
    residue_t [NODES-1:0] residue;
    if (level == 0) begin : g_digits
      for (genvar pair = 0; pair < PAIR_W; pair++) begin : g_pair
        logic high;
        logic low;
        assign high = exp_even[2*pair+1];
        assign low  = exp_even[2*pair];
        if (pair == PAIR_W - 1) begin : g_top
          assign residue[pair] = residue_add({1'b0, high}, {1'b0, low});
        end else begin : g_lower
          assign residue[pair] = (high & low) ? 2'd0 : {high, low};
        end
      end
    end else begin : g_reduce
      localparam int BELOW = (PAIR_W + (1 << (level - 1)) - 1) >> (level - 1);
      for (genvar node = 0; node < NODES; node++) begin : g_node
        if (2 * node + 1 < BELOW) begin : g_add
          assign residue[node] = residue_add(
              g_level[level-1].residue[2*node+1], g_level[level-1].residue[2*node]
          );
        end else begin : g_pass
          assign residue[node] = g_level[level-1].residue[2*node];
        end
      end
    end
  end

  residue_t             residue_before;
  // X is presented in EXP_W bits, which hold it whenever it is used.
  logic     [EXP_W-1:0] exp_rounded;
  logic     [EXP_W-1:0] exp_plus_one;

  assign residue_before = g_level[LEVELS].residue[0];
  assign exp_plus_one = EXP_W'(format.exp_adj) + EXP_W'(1);
  assign exp_rounded = format.carry ? exp_plus_one : EXP_W'(format.exp_adj);

  // A FIX value whose rounding carried past a full field has one integer digit too many.
  assign format.fallback = (format.fmt == FMT_FIX)
      & (format.nofit | (format.keep_full & format.carry));

  always_comb begin
    format.point = POINT_ONE;
    format.exp_shown = exp_rounded;
    if (!format.fallback) begin
      case (format.fmt)
        FMT_ENG: begin
          if (format.carry && residue_before == RESIDUE_TOP) begin
            // e moved onto a multiple of three: one integer digit.
            format.point = POINT_ONE;
            format.exp_shown = exp_plus_one;
          end else begin
            // e mod 3 is the residue before rounding, plus one on a carry; X is the same
            // multiple of three either way.
            format.point = POINT_ONE + POINT_W'(residue_before) + POINT_W'(format.carry);
            format.exp_shown = EXP_W'(format.exp_adj - XEXP_W'(residue_before));
          end
        end
        FMT_FIX: begin
          format.point = POINT_W'(exp_rounded) + POINT_ONE;
          format.exp_shown = '0;
        end
        default: begin
          format.point = POINT_ONE;
          format.exp_shown = exp_rounded;
        end
      endcase
    end
  end

endmodule
