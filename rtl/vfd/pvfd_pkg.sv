// pvfd_pkg: parameter range, register map, field positions, reset values, display-memory
// entry format, character codes and segment patterns of pundit_vfd. The specification's
// vfd chapter is the reference.
package pvfd_pkg;

  // Parameter range.
  localparam int GRIDS_MIN = 2;
  localparam int GRIDS_MAX = 16;
  localparam int GRIDS_DEFAULT = 12;
  localparam int GRID_IDX_W = 4;
  localparam int GRIDS_FIELD_W = 5;

  // Host word and address window.
  localparam int HOST_W = 32;
  localparam int ADDR_W = 12;
  localparam int WORD_LSB = 2;
  localparam logic [3:0] SEL_ALL = 4'b1111;

  // Register byte addresses within the 4 KiB window.
  localparam logic [ADDR_W-1:0] ADDR_CTRL = 12'h000;
  localparam logic [ADDR_W-1:0] ADDR_STATUS = 12'h004;
  localparam logic [ADDR_W-1:0] ADDR_COMMAND = 12'h008;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_EN = 12'h00C;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_CAUSE = 12'h010;
  localparam logic [ADDR_W-1:0] ADDR_PRESCALE = 12'h020;
  localparam logic [ADDR_W-1:0] ADDR_SLOT = 12'h024;
  localparam logic [ADDR_W-1:0] ADDR_BRIGHT = 12'h028;
  localparam logic [ADDR_W-1:0] ADDR_FIL_CTRL = 12'h030;
  localparam logic [ADDR_W-1:0] ADDR_FIL_TIME = 12'h034;
  // Display memory windows: entry k at FIRST + 4k for k < GRIDS; the rest of each
  // 16-word window is unmapped.
  localparam logic [ADDR_W-1:0] ADDR_BACK_FIRST = 12'h100;
  localparam logic [ADDR_W-1:0] ADDR_FRONT_FIRST = 12'h140;
  localparam int BANK_WINDOW_WORDS = 16;

  // CTRL fields.
  localparam int CTRL_SCAN_EN = 0;
  localparam int CTRL_LZB_EN = 1;

  // STATUS fields.
  localparam int STATUS_SWAP_PENDING = 0;
  localparam int STATUS_FRONT = 1;
  localparam int STATUS_SCANNING = 2;
  localparam int STATUS_FIL_RUNNING = 3;
  localparam int STATUS_GRID_LSB = 8;
  localparam int STATUS_GRID_MSB = 11;
  localparam int STATUS_GRIDS_LSB = 16;
  localparam int STATUS_GRIDS_MSB = 20;

  // COMMAND fields.
  localparam int COMMAND_SWAP = 0;

  // Interrupt causes: bit positions in IRQ_EN and IRQ_CAUSE.
  localparam int CAUSE_W = 2;
  localparam int CAUSE_SWAP = 0;
  localparam int CAUSE_FRAME = 1;

  // PRESCALE: one scan tick every PRESCALE + 1 clocks.
  localparam int PRESCALE_W = 16;
  localparam int PRESCALE_LSB = 0;
  localparam int PRESCALE_MIN = 1;
  localparam logic [PRESCALE_W-1:0] PRESCALE_RESET = 16'd99;

  // SLOT: slot length and blanking, in scan ticks.
  localparam int SLOT_LEN_W = 12;
  localparam int SLOT_LEN_LSB = 0;
  localparam int BLANK_LEN_W = 12;
  localparam int BLANK_LEN_LSB = 16;
  localparam int BLANK_LEN_MIN = 1;
  // The part of a slot after blanking holds at least this many brightness steps.
  localparam int ON_STEPS_MIN = 64;
  localparam logic [SLOT_LEN_W-1:0] SLOT_LEN_RESET = 12'd320;
  localparam logic [BLANK_LEN_W-1:0] BLANK_LEN_RESET = 12'd32;

  // BRIGHT: on-time in scan ticks, clamped to the slot's non-blank part.
  localparam int BRIGHT_W = 12;
  localparam int BRIGHT_LSB = 0;
  localparam logic [BRIGHT_W-1:0] BRIGHT_RESET = 12'd288;

  // FIL_CTRL and FIL_TIME: filament half period and dead time, in clocks.
  localparam int FIL_CTRL_EN = 0;
  localparam int FIL_HALF_W = 16;
  localparam int FIL_HALF_LSB = 0;
  localparam int FIL_DEAD_W = 16;
  localparam int FIL_DEAD_LSB = 16;
  localparam int FIL_DEAD_MIN = 1;
  localparam int FIL_COUNT_W = FIL_HALF_W + 1;
  localparam logic [FIL_HALF_W-1:0] FIL_HALF_RESET = 16'd10000;
  localparam logic [FIL_DEAD_W-1:0] FIL_DEAD_RESET = 16'd200;

  // Anode bit order of anode_o and of a raw entry: segments a..g, decimal point, comma.
  localparam int ANODE_W = 9;
  localparam int SEG_W = 7;
  localparam int ANODE_SEG_LSB = 0;
  localparam int ANODE_DP = 7;
  localparam int ANODE_COMMA = 8;

  // Display-memory entry: host word bit positions.
  localparam int ENTRY_CHAR_LSB = 0;
  localparam int ENTRY_CHAR_MSB = 4;
  localparam int ENTRY_SEG_LSB = 0;
  localparam int ENTRY_SEG_MSB = 6;
  localparam int ENTRY_DP = 7;
  localparam int ENTRY_COMMA = 8;
  localparam int ENTRY_RAW = 15;

  // A stored entry: the bits the host word defines, everything else reads 0. In decoded
  // mode body[4:0] is the character code and body[6:5] are kept but not shown.
  typedef struct packed {
    logic             raw;
    logic             comma;
    logic             dp;
    logic [SEG_W-1:0] body;
  } entry_t;
  localparam int ENTRY_W = $bits(entry_t);

  // Character codes. 0x00..0x0F are pundit_calc's display codes; the unnamed codes
  // 0x0A..0x0D and 0x1F show blank.
  localparam int CHAR_W = 5;
  typedef enum logic [CHAR_W-1:0] {
    CHAR_0       = 5'h00,
    CHAR_1       = 5'h01,
    CHAR_2       = 5'h02,
    CHAR_3       = 5'h03,
    CHAR_4       = 5'h04,
    CHAR_5       = 5'h05,
    CHAR_6       = 5'h06,
    CHAR_7       = 5'h07,
    CHAR_8       = 5'h08,
    CHAR_9       = 5'h09,
    CHAR_MINUS   = 5'h0E,
    CHAR_BLANK   = 5'h0F,
    CHAR_UPPER_A = 5'h10,
    CHAR_LOWER_B = 5'h11,
    CHAR_UPPER_C = 5'h12,
    CHAR_LOWER_D = 5'h13,
    CHAR_UPPER_E = 5'h14,
    CHAR_UPPER_F = 5'h15,
    CHAR_UPPER_H = 5'h16,
    CHAR_UPPER_L = 5'h17,
    CHAR_LOWER_N = 5'h18,
    CHAR_LOWER_O = 5'h19,
    CHAR_UPPER_O = 5'h1A,
    CHAR_UPPER_P = 5'h1B,
    CHAR_LOWER_R = 5'h1C,
    CHAR_LOWER_T = 5'h1D,
    CHAR_UPPER_U = 5'h1E
  } char_e;

  // Segment patterns {g,f,e,d,c,b,a}, active high; digits and minus are pundit_calc's.
  localparam logic [SEG_W-1:0] SEG_0 = 7'b0111111;
  localparam logic [SEG_W-1:0] SEG_1 = 7'b0000110;
  localparam logic [SEG_W-1:0] SEG_2 = 7'b1011011;
  localparam logic [SEG_W-1:0] SEG_3 = 7'b1001111;
  localparam logic [SEG_W-1:0] SEG_4 = 7'b1100110;
  localparam logic [SEG_W-1:0] SEG_5 = 7'b1101101;
  localparam logic [SEG_W-1:0] SEG_6 = 7'b1111101;
  localparam logic [SEG_W-1:0] SEG_7 = 7'b0100111;
  localparam logic [SEG_W-1:0] SEG_8 = 7'b1111111;
  localparam logic [SEG_W-1:0] SEG_9 = 7'b1101111;
  localparam logic [SEG_W-1:0] SEG_MINUS = 7'b1000000;
  localparam logic [SEG_W-1:0] SEG_OFF = 7'b0000000;
  localparam logic [SEG_W-1:0] SEG_UPPER_A = 7'b1110111;
  localparam logic [SEG_W-1:0] SEG_LOWER_B = 7'b1111100;
  localparam logic [SEG_W-1:0] SEG_UPPER_C = 7'b0111001;
  localparam logic [SEG_W-1:0] SEG_LOWER_D = 7'b1011110;
  localparam logic [SEG_W-1:0] SEG_UPPER_E = 7'b1111001;
  localparam logic [SEG_W-1:0] SEG_UPPER_F = 7'b1110001;
  localparam logic [SEG_W-1:0] SEG_UPPER_H = 7'b1110110;
  localparam logic [SEG_W-1:0] SEG_UPPER_L = 7'b0111000;
  localparam logic [SEG_W-1:0] SEG_LOWER_N = 7'b1010100;
  localparam logic [SEG_W-1:0] SEG_LOWER_O = 7'b1011100;
  localparam logic [SEG_W-1:0] SEG_UPPER_O = 7'b0111111;
  localparam logic [SEG_W-1:0] SEG_UPPER_P = 7'b1110011;
  localparam logic [SEG_W-1:0] SEG_LOWER_R = 7'b1010000;
  localparam logic [SEG_W-1:0] SEG_LOWER_T = 7'b1111000;
  localparam logic [SEG_W-1:0] SEG_UPPER_U = 7'b0111110;

  // Reset contents of both display banks: decoded blank, no decimal point, no comma.
  localparam entry_t ENTRY_RESET = '{
      raw: 1'b0,
      comma: 1'b0,
      dp: 1'b0,
      body: SEG_W'(CHAR_BLANK)
  };

  // Reset bank roles: bank 0 is in front.
  localparam logic FRONT_RESET = 1'b0;

  // Scanner and filament driver states.
  typedef enum logic {
    SCAN_IDLE = 1'b0,
    SCAN_RUN  = 1'b1
  } scan_state_e;

  typedef enum logic {
    FIL_OFF = 1'b0,
    FIL_RUN = 1'b1
  } fil_state_e;

endpackage
