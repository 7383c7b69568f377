// pcalc_spec_fault_decode: the fault conditions of a micro-instruction word, decoded from
// the specification's encoding tables alone (doc/isa.rst, doc/pipeline.rst), so that the
// proofs and their simulation twins do not lean on the sequencer's own decode.
module pcalc_spec_fault_decode
  import pcalc_pkg::*;
(
    // The word without IMM[7:4], which no fault condition looks at.
    input  logic [INSTR_W-1:RSVD_LSB] fields,
    input  logic [       DIGIT_W-1:0] digit_imm,            // IMM[3:0]
    output logic                      undefined_op,         // OP 25..31
    output logic                      undefined_cnt,        // CNT 15
    output logic                      undefined_next,       // NEXT 7
    output logic                      undefined_cond,       // COND 13..15
    output logic                      reserved_bits,        // bits 9:8 not 00
    output logic                      double_shift_same,    // SLD or SRD with RD equal to RS
    output logic                      digit_imm_over_nine,  // a used digit immediate over 9
    output logic                      undefined_encoding,   // any of the six above: BAD_OPCODE
    output logic                      reads_rd,             // rd is a checked operand
    output logic                      reads_rs              // rs is a checked operand
);

  // The specification's first undefined code of each field.
  localparam logic [OP_MSB-OP_LSB:0] OP_FIRST_UNDEFINED = 5'd25;
  localparam logic [CNT_MSB-CNT_LSB:0] CNT_UNDEFINED = 4'd15;
  localparam logic [NEXT_MSB-NEXT_LSB:0] NEXT_UNDEFINED = 3'd7;
  localparam logic [COND_MSB-COND_LSB:0] COND_FIRST_UNDEFINED = 4'd13;
  localparam logic [RSVD_MSB-RSVD_LSB:0] RESERVED_ZERO = '0;
  localparam logic [DIGIT_W-1:0] DIGIT_MAX_BCD = 4'd9;

  logic [OP_MSB-OP_LSB:0] op_field;
  logic [RD_MSB-RD_LSB:0] rd_field;
  logic [RS_MSB-RS_LSB:0] rs_field;
  logic [CNT_MSB-CNT_LSB:0] cnt_field;
  logic [NEXT_MSB-NEXT_LSB:0] next_field;
  logic [COND_MSB-COND_LSB:0] cond_field;
  logic [RSVD_MSB-RSVD_LSB:0] reserved_field;
  logic op_double_shift;
  logic uses_digit_imm;
  logic cnt_reads_rs;

  assign op_field = fields[OP_MSB:OP_LSB];
  assign rd_field = fields[RD_MSB:RD_LSB];
  assign rs_field = fields[RS_MSB:RS_LSB];
  assign cnt_field = fields[CNT_MSB:CNT_LSB];
  assign next_field = fields[NEXT_MSB:NEXT_LSB];
  assign cond_field = fields[COND_MSB:COND_LSB];
  assign reserved_field = fields[RSVD_MSB:RSVD_LSB];

  assign op_double_shift = (op_field == OP_SLD) || (op_field == OP_SRD);
  // IMM[3:0] is a digit for LDI, SHLI, SHRI and the DC_IMM counter operation only; the
  // DSPS/DSPD blank mask and the LC_IMM load are not digits.
  assign uses_digit_imm = (op_field == OP_LDI) || (op_field == OP_SHLI) || (op_field == OP_SHRI)
      || (cnt_field == CNT_DC_IMM);
  assign cnt_reads_rs = (cnt_field == CNT_DC_RS0) || (cnt_field == CNT_DC_RS1)
      || (cnt_field == CNT_LCD_DCRS0) || (cnt_field == CNT_LCDEC_DCRS1);

  assign undefined_op = op_field >= OP_FIRST_UNDEFINED;
  assign undefined_cnt = cnt_field == CNT_UNDEFINED;
  assign undefined_next = next_field == NEXT_UNDEFINED;
  assign undefined_cond = cond_field >= COND_FIRST_UNDEFINED;
  assign reserved_bits = reserved_field != RESERVED_ZERO;
  assign double_shift_same = op_double_shift && (rd_field == rs_field);
  assign digit_imm_over_nine = uses_digit_imm && (digit_imm > DIGIT_MAX_BCD);
  assign undefined_encoding = undefined_op || undefined_cnt || undefined_next || undefined_cond
      || reserved_bits || double_shift_same;

  // The "reads" column of the data-operation table: rd for the two-operand arithmetic and
  // the double shifts; rs for those, the one-operand moves and shifts and the display writes.
  always_comb begin
    unique case (op_field)
      OP_ADD, OP_SUB, OP_CMP, OP_ADDX, OP_SUBX, OP_SLD, OP_SRD: reads_rd = 1'b1;
      default: reads_rd = 1'b0;
    endcase
    unique case (op_field)
      OP_ADD, OP_SUB, OP_CMP, OP_ADDX, OP_SUBX, OP_NINE, OP_TEN, OP_MOV, OP_TST, OP_SHL0,
      OP_SHLD, OP_SHLX, OP_SHLI, OP_SHR0, OP_SHRD, OP_SHRX, OP_SHRI, OP_SLD, OP_SRD, OP_DSPS,
      OP_DSPD:
      reads_rs = 1'b1;
      default: reads_rs = cnt_reads_rs;
    endcase
  end

endmodule
