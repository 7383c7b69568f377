// pnorm_incr: BCD increment at the last kept place. Kogge-Stone prefix tree of ANDs over the
// per-digit propagate (discarded or 9), as in the arithmetic unit: log2 depth, fan-out two.
module pnorm_incr
  import pnorm_pkg::*;
#(
    parameter int DIGITS = OUT_DIGITS_DEFAULT
) (
    pnorm_incr_if.unit incr
);

  localparam int LEVELS = $clog2(DIGITS);

  logic [DIGITS-1:0][DIGIT_W-1:0] digit;
  logic [DIGITS-1:0]              propagate;

  assign digit = incr.digits;

  for (genvar position = 0; position < DIGITS; position++) begin : g_propagate
    assign propagate[position] = incr.skip[position] | (digit[position] == DIGIT_NINE);
  end

  // Level k holds, for every digit i, the AND of propagate over digits i down to
  // i - 2^k + 1 (clipped at digit 0); the last level is the whole prefix.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    logic [DIGITS-1:0] group;
    if (level == 0) begin : g_leaf
      assign group = propagate;
    end else begin : g_node
      localparam int SPAN = 1 << (level - 1);
      for (genvar position = 0; position < DIGITS; position++) begin : g_digit
        if (position >= SPAN) begin : g_combine
          assign group[position] = g_level[level-1].group[position]
              & g_level[level-1].group[position-SPAN];
        end else begin : g_done
          assign group[position] = g_level[level-1].group[position];
        end
      end
    end
  end

  logic [DIGITS-1:0] prefix;
  logic [DIGITS-1:0] carry_in;

  assign prefix = g_level[LEVELS].group;
  // Only this AND waits for the round-up decision; the tree runs beside it.
  assign carry_in = {prefix[DIGITS-2:0], 1'b1} & {DIGITS{incr.inc}};
  assign incr.carry = incr.inc & prefix[DIGITS-1];

  // Both candidates of every digit exist before its carry, which only drives a select.
  logic [DIGITS-1:0][DIGIT_W-1:0] rounded;

  for (genvar position = 0; position < DIGITS; position++) begin : g_digit
    logic [DIGIT_W-1:0] bumped;
    assign bumped = (digit[position] == DIGIT_NINE) ? DIGIT_ZERO : digit[position] + DIGIT_ONE;
    always_comb begin
      if (incr.skip[position]) begin
        rounded[position] = DIGIT_ZERO;
      end else if (carry_in[position]) begin
        rounded[position] = bumped;
      end else begin
        rounded[position] = digit[position];
      end
    end
  end

  assign incr.result = rounded;

endmodule
