// pcalc_alu_prefix: Kogge-Stone parallel-prefix tree over the digits' (generate, propagate)
// pairs. Output i is the group pair of digits i down to 0, after ceil(log2(WIDTH)) levels.
module pcalc_alu_prefix #(
    parameter int WIDTH = 17
) (
    input  logic [WIDTH-1:0] gen_i,
    input  logic [WIDTH-1:0] prop_i,
    output logic [WIDTH-1:0] group_gen_o,
    output logic [WIDTH-1:0] group_prop_o
);

  localparam int LEVELS = $clog2(WIDTH);

  // Level k holds, for every digit i, the group of 2**k digits ending at i (clipped at digit 0).
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    logic [WIDTH-1:0] gen;
    logic [WIDTH-1:0] prop;
    if (level == 0) begin : g_leaf
      assign gen  = gen_i;
      assign prop = prop_i;
    end else begin : g_node
      localparam int SPAN = 1 << (level - 1);
      for (genvar digit = 0; digit < WIDTH; digit++) begin : g_digit
        if (digit >= SPAN) begin : g_combine
          // Each node of the level below feeds two here, its own digit and the one SPAN above.
          assign gen[digit] = g_level[level-1].gen[digit]
              | (g_level[level-1].prop[digit] & g_level[level-1].gen[digit-SPAN]);
          assign prop[digit] = g_level[level-1].prop[digit] & g_level[level-1].prop[digit-SPAN];
        end else begin : g_done
          assign gen[digit]  = g_level[level-1].gen[digit];
          assign prop[digit] = g_level[level-1].prop[digit];
        end
      end
    end
  end

  assign group_gen_o  = g_level[LEVELS].gen;
  assign group_prop_o = g_level[LEVELS].prop;

endmodule
