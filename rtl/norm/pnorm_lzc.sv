// pnorm_lzc: leading-zero digit count over DIGITS BCD digits, a tree of $clog2(DIGITS)
// levels with no digit-by-digit chain. An all-zero coefficient counts DIGITS.
module pnorm_lzc
  import pnorm_pkg::*;
#(
    parameter int DIGITS = IN_DIGITS_DEFAULT
) (
    pnorm_lzc_if.unit lzc
);

  localparam int LEVELS = $clog2(DIGITS);
  localparam int LEAVES = 1 << LEVELS;
  localparam int COUNT_W = $clog2(DIGITS + 1);

  // Leaves: one per digit, padded below digit 0 to a power of two with non-zero digits so
  // the padding never adds to the count.
  logic [LEAVES-1:0] leaf_zero;

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < LEAVES - DIGITS) begin : g_pad
      assign leaf_zero[leaf] = 1'b0;
    end else begin : g_digit
      localparam int DIGIT = leaf - (LEAVES - DIGITS);
      assign leaf_zero[leaf] = ~|lzc.coef[DIGIT_W*DIGIT+:DIGIT_W];
    end
  end

  // Level k node n covers leaves n*2^k .. n*2^k + 2^k - 1: zero says all of them are zero,
  // count (k bits) is the zeros above its top non-zero leaf when zero is clear. A pair
  // takes the upper count, or the upper width plus the lower count when the upper half
  // is all zero; the upper width is 2^(k-1), so that sum is a concatenation.
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int NODES = LEAVES >> level;
    logic [NODES-1:0]            zero;
    logic [NODES-1:0][level-1:0] count;
    for (genvar node = 0; node < NODES; node++) begin : g_node
      if (level == 1) begin : g_pair
        assign zero[node]  = leaf_zero[2*node+1] & leaf_zero[2*node];
        assign count[node] = leaf_zero[2*node+1];
      end else begin : g_merge
        logic upper_zero;
        assign upper_zero = g_level[level-1].zero[2*node+1];
        assign zero[node] = upper_zero & g_level[level-1].zero[2*node];
        assign count[node] = upper_zero ? {1'b1, g_level[level-1].count[2*node]}
            : {1'b0, g_level[level-1].count[2*node+1]};
      end
    end
  end

  logic tree_zero;
  logic [LEVELS-1:0] tree_count;

  assign tree_zero  = g_level[LEVELS].zero[0];
  assign tree_count = g_level[LEVELS].count[0];

  // Padding is non-zero, so the tree is all zero only when DIGITS is a power of two.
  assign lzc.count  = tree_zero ? COUNT_W'(DIGITS) : COUNT_W'(tree_count);
  assign lzc.zero   = ~|lzc.coef;

endmodule
