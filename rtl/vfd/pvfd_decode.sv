// pvfd_decode: character decoder for the slot's grid. Decoded entries go through the
// character table, raw entries show their own anode bits, and leading-zero blanking turns
// off the zeros left of the number. Combinational; the anode unit registers the result.
module pvfd_decode
  import pvfd_pkg::*;
#(
    parameter int GRIDS = GRIDS_DEFAULT
) (
    pvfd_cfg_if.decode   cfg,
    pvfd_front_if.decode front,
    pvfd_scan_if.decode  scan
);

  localparam logic [ANODE_W-1:0] ANODES_OFF = '0;

  function automatic logic [SEG_W-1:0] segments_of(input logic [CHAR_W-1:0] code);
    logic [SEG_W-1:0] segments;
    case (code)
      CHAR_0:       segments = SEG_0;
      CHAR_1:       segments = SEG_1;
      CHAR_2:       segments = SEG_2;
      CHAR_3:       segments = SEG_3;
      CHAR_4:       segments = SEG_4;
      CHAR_5:       segments = SEG_5;
      CHAR_6:       segments = SEG_6;
      CHAR_7:       segments = SEG_7;
      CHAR_8:       segments = SEG_8;
      CHAR_9:       segments = SEG_9;
      CHAR_MINUS:   segments = SEG_MINUS;
      CHAR_UPPER_A: segments = SEG_UPPER_A;
      CHAR_LOWER_B: segments = SEG_LOWER_B;
      CHAR_UPPER_C: segments = SEG_UPPER_C;
      CHAR_LOWER_D: segments = SEG_LOWER_D;
      CHAR_UPPER_E: segments = SEG_UPPER_E;
      CHAR_UPPER_F: segments = SEG_UPPER_F;
      CHAR_UPPER_H: segments = SEG_UPPER_H;
      CHAR_UPPER_L: segments = SEG_UPPER_L;
      CHAR_LOWER_N: segments = SEG_LOWER_N;
      CHAR_LOWER_O: segments = SEG_LOWER_O;
      CHAR_UPPER_O: segments = SEG_UPPER_O;
      CHAR_UPPER_P: segments = SEG_UPPER_P;
      CHAR_LOWER_R: segments = SEG_LOWER_R;
      CHAR_LOWER_T: segments = SEG_LOWER_T;
      CHAR_UPPER_U: segments = SEG_UPPER_U;
      // The blank code and the unnamed codes show nothing.
      default:      segments = SEG_OFF;
    endcase
    return segments;
  endfunction

  function automatic logic [ANODE_W-1:0] anodes_of(input entry_t entry);
    logic [SEG_W-1:0] segments;
    if (entry.raw) begin
      segments = entry.body;
    end else begin
      segments = segments_of(entry.body[ENTRY_CHAR_MSB:ENTRY_CHAR_LSB]);
    end
    return {entry.comma, entry.dp, segments};
  endfunction

  // Per entry: its character code (decoded mode; body bits above it are kept, not shown),
  // whether it is decoded without a decimal point, a zero, and passable: a zero, minus or
  // blank that a run of blanked leading zeros goes on over. left_passable[k] says every
  // entry left of k, k+1 .. GRIDS-1, is passable.
  logic [GRIDS-1:0][CHAR_W-1:0] codes;
  logic [GRIDS-1:0]             plain;
  logic [GRIDS-1:0]             zero;
  logic [GRIDS-1:0]             passable;
  logic [GRIDS-1:0]             left_passable;
  logic [GRIDS-1:0]             blanked;

  always_comb begin
    for (int k = 0; k < GRIDS; k++) begin
      codes[k] = front.entries[k].body[ENTRY_CHAR_MSB:ENTRY_CHAR_LSB];
      plain[k] = ~front.entries[k].raw & ~front.entries[k].dp;
      zero[k] = plain[k] & (codes[k] == CHAR_0);
      passable[k] = plain[k] &
          ((codes[k] == CHAR_0) | (codes[k] == CHAR_MINUS) | (segments_of(codes[k]) == SEG_OFF));
    end
    left_passable[GRIDS-1] = 1'b1;
    for (int k = GRIDS - 2; k >= 0; k--) begin
      left_passable[k] = left_passable[k+1] & passable[k+1];
    end
    // Grid 0 is never blanked, so a value of all zeros still shows one 0.
    blanked[0] = 1'b0;
    for (int k = 1; k < GRIDS; k++) begin
      blanked[k] = cfg.lzb_en & zero[k] & left_passable[k];
    end
  end

  always_comb begin
    scan.pattern = ANODES_OFF;
    for (int k = 0; k < GRIDS; k++) begin
      if ((scan.grid_idx == GRID_IDX_W'(k)) && !blanked[k]) begin
        scan.pattern = anodes_of(front.entries[k]);
      end
    end
  end

endmodule
