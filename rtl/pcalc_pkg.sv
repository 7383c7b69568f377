// pcalc_pkg: parameters, micro-instruction encodings, address map and CSR fields shared by
// every pundit-calc unit and by the testbench. The specification (doc/) is the reference.
package pcalc_pkg;

  // Parameter ranges.
  localparam int DIGITS_MIN = 3;
  localparam int DIGITS_MAX = 16;
  localparam int DIGITS_DEFAULT = 12;
  localparam int SCAN_DIV_MIN = 16;
  localparam int SCAN_DIV_MAX = 1048575;
  localparam int SCAN_DIV_DEFAULT = 3686;
  localparam int SCAN_CNT_W = 20;

  // Sequencer geometry.
  localparam int PC_W = 8;
  localparam int PSTORE_WORDS = 256;
  localparam int INSTR_W = 32;
  localparam int NUM_REGS = 8;
  localparam int REG_IDX_W = 3;
  localparam int STACK_DEPTH = 4;
  localparam int STACK_PTR_W = 3;
  localparam int LC_W = 8;
  localparam int DIGIT_W = 4;

  // Host data word of the Wishbone slave and the register file's host port; the instruction
  // word happens to be as wide, but the two are separate quantities.
  localparam int HOST_W = 32;

  // Digits on the display, written by the sequencer's display operations.
  localparam int DISP_DIGITS = 4;

  // Sign nibble of the documents' result format, also display codes.
  localparam logic [3:0] SIGN_POSITIVE = 4'b0000;
  localparam logic [3:0] SIGN_CARRY = 4'b0001;
  localparam logic [3:0] SIGN_NEGATIVE = 4'b1110;
  localparam logic [3:0] DISP_CODE_MINUS = 4'b1110;
  localparam logic [3:0] DISP_CODE_BLANK = 4'b1111;

  // Micro-instruction fields.
  localparam int OP_MSB = 31;
  localparam int OP_LSB = 27;
  localparam int RD_MSB = 26;
  localparam int RD_LSB = 24;
  localparam int RS_MSB = 23;
  localparam int RS_LSB = 21;
  localparam int CNT_MSB = 20;
  localparam int CNT_LSB = 17;
  localparam int NEXT_MSB = 16;
  localparam int NEXT_LSB = 14;
  localparam int COND_MSB = 13;
  localparam int COND_LSB = 10;
  localparam int RSVD_MSB = 9;
  localparam int RSVD_LSB = 8;
  localparam int IMM_MSB = 7;
  localparam int IMM_LSB = 0;

  // Data operations. Codes 25..31 are undefined (BAD_OPCODE).
  typedef enum logic [4:0] {
    OP_NOP  = 5'd0,
    OP_ADD  = 5'd1,
    OP_SUB  = 5'd2,
    OP_CMP  = 5'd3,
    OP_ADDX = 5'd4,
    OP_SUBX = 5'd5,
    OP_NINE = 5'd6,
    OP_TEN  = 5'd7,
    OP_MOV  = 5'd8,
    OP_TST  = 5'd9,
    OP_LDI  = 5'd10,
    OP_CLR  = 5'd11,
    OP_SHL0 = 5'd12,
    OP_SHLD = 5'd13,
    OP_SHLX = 5'd14,
    OP_SHLI = 5'd15,
    OP_SHR0 = 5'd16,
    OP_SHRD = 5'd17,
    OP_SHRX = 5'd18,
    OP_SHRI = 5'd19,
    OP_SLD  = 5'd20,
    OP_SRD  = 5'd21,
    OP_KEY  = 5'd22,
    OP_DSPS = 5'd23,
    OP_DSPD = 5'd24
  } op_e;
  localparam logic [4:0] OP_LAST_DEFINED = 5'd24;

  // Counter operations. Code 15 is undefined.
  typedef enum logic [3:0] {
    CNT_NONE        = 4'd0,
    CNT_LC_DIGITS   = 4'd1,
    CNT_LC_DEC      = 4'd2,
    CNT_LC_IMM      = 4'd3,
    CNT_DC_CLEAR    = 4'd4,
    CNT_DC_RS0      = 4'd5,
    CNT_DC_RS1      = 4'd6,
    CNT_DC_INC      = 4'd7,
    CNT_DC_DEC      = 4'd8,
    CNT_DC_INC_NN   = 4'd9,
    CNT_DC_IMM      = 4'd10,
    CNT_LCD_DCCLR   = 4'd11,
    CNT_LCD_DCRS0   = 4'd12,
    CNT_LCDEC_DCCLR = 4'd13,
    CNT_LCDEC_DCRS1 = 4'd14
  } cnt_e;
  localparam logic [3:0] CNT_LAST_DEFINED = 4'd14;

  // Next-address operations. Code 7 is undefined.
  typedef enum logic [2:0] {
    NEXT_CONT = 3'd0,
    NEXT_BR   = 3'd1,
    NEXT_CALL = 3'd2,
    NEXT_RET  = 3'd3,
    NEXT_TW   = 3'd4,
    NEXT_HALT = 3'd5,
    NEXT_TRAP = 3'd6
  } next_e;
  localparam logic [2:0] NEXT_LAST_DEFINED = 3'd6;

  // Branch conditions. Codes 13..15 are undefined.
  typedef enum logic [3:0] {
    COND_ALWAYS = 4'd0,
    COND_C      = 4'd1,
    COND_NC     = 4'd2,
    COND_Z      = 4'd3,
    COND_NZ     = 4'd4,
    COND_N      = 4'd5,
    COND_NN     = 4'd6,
    COND_LCZ    = 4'd7,
    COND_LCNZ   = 4'd8,
    COND_DCZ    = 4'd9,
    COND_DCNZ   = 4'd10,
    COND_KEY    = 4'd11,
    COND_NKEY   = 4'd12
  } cond_e;
  localparam logic [3:0] COND_LAST_DEFINED = 4'd12;

  // Arithmetic unit operations (pcalc_alu).
  typedef enum logic [3:0] {
    ALU_ADD   = 4'd0,
    ALU_SUB   = 4'd1,
    ALU_ADDX  = 4'd2,
    ALU_SUBX  = 4'd3,
    ALU_NINES = 4'd4,
    ALU_TENS  = 4'd5,
    ALU_PASS  = 4'd6,
    ALU_SHL   = 4'd7,
    ALU_SHR   = 4'd8
  } alu_op_e;

  // Host address map: byte addresses within the 4 KiB window.
  localparam logic [11:0] ADDR_PSTORE_FIRST = 12'h000;
  localparam logic [11:0] ADDR_PSTORE_LAST = 12'h3FC;
  localparam logic [11:0] ADDR_RF_FIRST = 12'h400;
  localparam logic [11:0] ADDR_RF_LAST = 12'h43C;
  localparam logic [11:0] ADDR_CSR = 12'h800;

  // CSR bit positions.
  localparam int CSR_PC_LSB = 0;
  localparam int CSR_PC_MSB = 7;
  localparam int CSR_START = 8;
  localparam int CSR_CONTINUE = 9;
  localparam int CSR_STEP = 10;
  localparam int CSR_STOP = 11;
  localparam int CSR_RUNNING = 12;
  localparam int CSR_IRQ_EN = 13;
  localparam int CSR_CAUSE_LSB = 16;
  localparam int CSR_KEY_OVERRUN = 21;
  localparam int CSR_FLAG_C = 24;
  localparam int CSR_FLAG_Z = 25;
  localparam int CSR_FLAG_N = 26;
  localparam int CSR_KEY_AVAIL = 27;
  localparam int CSR_KEY_CODE_LSB = 28;
  localparam int CSR_KEY_CODE_MSB = 31;

  // Sticky halt causes, one bit each, CSR bits 16..20 in this order.
  localparam int CAUSE_W = 5;
  localparam int CAUSE_DONE = 0;
  localparam int CAUSE_INVALID = 1;
  localparam int CAUSE_DIV_ZERO = 2;
  localparam int CAUSE_BAD_OPCODE = 3;
  localparam int CAUSE_STOPPED = 4;

endpackage
