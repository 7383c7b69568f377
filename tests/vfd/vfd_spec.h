// pundit_vfd figures typed in from the specification's vfd chapter (register map, fields,
// reset values, entry format, character table) for the reference model and the tests.
#pragma once
#include <cstdint>

namespace pvfd_tb {

// Register byte addresses.
constexpr uint32_t ADDR_CTRL = 0x000, ADDR_STATUS = 0x004, ADDR_COMMAND = 0x008,
                   ADDR_IRQ_EN = 0x00C, ADDR_IRQ_CAUSE = 0x010, ADDR_PRESCALE = 0x020,
                   ADDR_SLOT = 0x024, ADDR_BRIGHT = 0x028, ADDR_FIL_CTRL = 0x030,
                   ADDR_FIL_TIME = 0x034, ADDR_BACK = 0x100, ADDR_FRONT = 0x140;
constexpr uint32_t ADDR_WINDOW_MASK = 0xFFF;
constexpr uint32_t BANK_WINDOW_WORDS = 16;
constexpr uint32_t SEL_ALL = 0xF;

// Fields.
constexpr uint32_t CTRL_SCAN_EN = 1u << 0, CTRL_LZB_EN = 1u << 1;
constexpr uint32_t STATUS_SWAP_PENDING = 1u << 0, STATUS_FRONT = 1u << 1,
                   STATUS_SCANNING = 1u << 2, STATUS_FIL_RUNNING = 1u << 3;
constexpr unsigned STATUS_GRID_LSB = 8, STATUS_GRIDS_LSB = 16;
constexpr uint32_t COMMAND_SWAP = 1u << 0;
constexpr uint32_t CAUSE_SWAP = 1u << 0, CAUSE_FRAME = 1u << 1, CAUSE_MASK = 0x3;
constexpr uint32_t PRESCALE_MASK = 0xFFFF;
constexpr uint32_t SLOT_FIELD_MASK = 0xFFF;
constexpr unsigned SLOT_BLANK_LSB = 16;
constexpr uint32_t BRIGHT_MASK = 0xFFF;
constexpr uint32_t FIL_EN = 1u << 0;
constexpr uint32_t FIL_FIELD_MASK = 0xFFFF;
constexpr unsigned FIL_DEAD_LSB = 16;
constexpr unsigned ON_STEPS_MIN = 64;

// Reset values.
constexpr uint32_t PRESCALE_RESET = 99, SLOT_LEN_RESET = 320, BLANK_LEN_RESET = 32,
                   BRIGHT_RESET = 288, FIL_HALF_RESET = 10000, FIL_DEAD_RESET = 200;

// Display-memory entry word.
constexpr uint32_t ENTRY_CHAR_MASK = 0x1F, ENTRY_BODY_MASK = 0x7F, ENTRY_DP = 1u << 7,
                   ENTRY_COMMA = 1u << 8, ENTRY_RAW = 1u << 15;
constexpr uint32_t ENTRY_STORED_MASK = ENTRY_RAW | ENTRY_COMMA | ENTRY_DP | ENTRY_BODY_MASK;
constexpr uint32_t ENTRY_RESET = 0x0000000F;

// Anode bits, as anode_o: segments a..g on 0..6, decimal point, comma.
constexpr uint32_t ANODE_SEG_MASK = 0x7F, ANODE_DP = 1u << 7, ANODE_COMMA = 1u << 8,
                   ANODE_MASK = 0x1FF;

// Character codes with a name in the chapter.
constexpr unsigned CHAR_COUNT = 32;
constexpr unsigned CHAR_ZERO = 0x00, CHAR_MINUS = 0x0E, CHAR_BLANK = 0x0F, CHAR_A = 0x10,
                   CHAR_LOWER_B = 0x11, CHAR_C = 0x12, CHAR_LOWER_D = 0x13, CHAR_E = 0x14,
                   CHAR_F = 0x15, CHAR_H = 0x16, CHAR_L = 0x17, CHAR_LOWER_N = 0x18,
                   CHAR_LOWER_O = 0x19, CHAR_UPPER_O = 0x1A, CHAR_P = 0x1B,
                   CHAR_LOWER_R = 0x1C, CHAR_LOWER_T = 0x1D, CHAR_U = 0x1E;

// Character table: segments {g..a} of every code, and what a viewer reads for it.
struct CharShape {
  uint8_t segments;
  char glyph;  // ' ' for blank
};
constexpr CharShape CHAR_TABLE[CHAR_COUNT] = {
    {0x3F, '0'}, {0x06, '1'}, {0x5B, '2'}, {0x4F, '3'}, {0x66, '4'}, {0x6D, '5'},
    {0x7D, '6'}, {0x27, '7'}, {0x7F, '8'}, {0x6F, '9'}, {0x00, ' '}, {0x00, ' '},
    {0x00, ' '}, {0x00, ' '}, {0x40, '-'}, {0x00, ' '}, {0x77, 'A'}, {0x7C, 'b'},
    {0x39, 'C'}, {0x5E, 'd'}, {0x79, 'E'}, {0x71, 'F'}, {0x76, 'H'}, {0x38, 'L'},
    {0x54, 'n'}, {0x5C, 'o'}, {0x3F, 'O'}, {0x73, 'P'}, {0x50, 'r'}, {0x78, 't'},
    {0x3E, 'U'}, {0x00, ' '},
};

// Legal ranges.
constexpr unsigned GRIDS_MIN = 2, GRIDS_MAX = 16;

}  // namespace pvfd_tb
