// pcalc_exec: execute stage. In D it reads rd and rs with forwarding from X and checks them
// for BCD; in X it runs the ALU and writes back the register pair, flags, sign and X digit,
// and performs the KEY and display operations.
module pcalc_exec
  import pcalc_pkg::*;
#(
    parameter int DIGITS = DIGITS_DEFAULT
) (
    input logic clk_i,
    input logic rst_i,
    pcalc_issue_if.exec issue,
    pcalc_rf_if.exec rf,
    pcalc_key_if.exec key,
    pcalc_disp_if.exec disp
);

  localparam int WORD_W = DIGIT_W * DIGITS;
  localparam logic [DIGIT_W-1:0] DIGIT_ZERO = 4'd0;
  localparam logic [DIGIT_W-1:0] DIGIT_ONE = 4'd1;
  localparam logic [DIGIT_W-1:0] KEY_CODE_TEN = 4'd10;

  if (DIGITS < DIGITS_MIN || DIGITS > DIGITS_MAX) begin : gen_digits_check
    $fatal(1, "pcalc_exec: DIGITS outside the specification's range");
  end

  // A nibble over 9 anywhere within the DIGITS digits.
  function automatic logic has_bad_digit(input logic [WORD_W-1:0] word);
    logic bad;
    bad = 1'b0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      bad = bad | (word[DIGIT_W*digit+3] & (word[DIGIT_W*digit+2] | word[DIGIT_W*digit+1]));
    end
    return bad;
  endfunction

  // ---------------------------------------------------------------------------------------
  // D stage: register read with forwarding from either X write port.
  // ---------------------------------------------------------------------------------------
  logic rd_from_port_a;
  logic rd_from_port_b;
  logic rs_from_port_a;
  logic rs_from_port_b;
  logic [WORD_W-1:0] rd_seen;
  logic [WORD_W-1:0] rs_seen;

  assign rf.rd_idx_a = issue.d_rd;
  assign rf.rd_idx_b = issue.d_rs;

  assign rd_from_port_a = rf.we_a && (rf.wr_idx_a == issue.d_rd);
  assign rd_from_port_b = rf.we_b && (rf.wr_idx_b == issue.d_rd);
  assign rs_from_port_a = rf.we_a && (rf.wr_idx_a == issue.d_rs);
  assign rs_from_port_b = rf.we_b && (rf.wr_idx_b == issue.d_rs);

  always_comb begin
    rd_seen = rf.rd_data_a;
    if (rd_from_port_a) begin
      rd_seen = rf.wr_data_a;
    end else if (rd_from_port_b) begin
      rd_seen = rf.wr_data_b;
    end
  end

  always_comb begin
    rs_seen = rf.rd_data_b;
    if (rs_from_port_a) begin
      rs_seen = rf.wr_data_a;
    end else if (rs_from_port_b) begin
      rs_seen = rf.wr_data_b;
    end
  end

  // Only register-file values are checked: X writes nothing but ALU results and key codes,
  // which are BCD, and the check then stays off the forwarding path.
  logic rd_file_bad;
  logic rs_file_bad;

  assign rd_file_bad = has_bad_digit(rf.rd_data_a);
  assign rs_file_bad = has_bad_digit(rf.rd_data_b);
  assign issue.d_rd_bad = issue.d_valid && !rd_from_port_a && !rd_from_port_b && rd_file_bad;
  assign issue.d_rs_bad = issue.d_valid && !rs_from_port_a && !rs_from_port_b && rs_file_bad;
  assign issue.d_rs_digit0 = rs_seen[DIGIT_W-1:0];
  assign issue.d_rs_digit1 = rs_seen[2*DIGIT_W-1:DIGIT_W];

  // Operand selection happens here, in D, so that nothing but the KEY code sits between the
  // X operand registers and the ALU on the ALU -> flag -> next-PC path.
  logic [WORD_W-1:0] alu_b_next;
  logic [DIGIT_W-1:0] digit_in_next;
  logic digit_in_from_x_next;

  always_comb begin
    unique case (issue.op)
      OP_SLD, OP_SRD: alu_b_next = rd_seen;
      OP_LDI: alu_b_next = WORD_W'(issue.imm);
      OP_CLR, OP_KEY: alu_b_next = '0;
      default: alu_b_next = rs_seen;
    endcase
  end

  always_comb begin
    digit_in_from_x_next = 1'b0;
    unique case (issue.op)
      OP_SHLD, OP_SHRD: digit_in_next = issue.dc;
      OP_SHLI, OP_SHRI: digit_in_next = issue.imm;
      OP_SLD: digit_in_next = rs_seen[WORD_W-1-:DIGIT_W];
      OP_SHLX, OP_SHRX, OP_SRD: begin
        digit_in_next = DIGIT_ZERO;
        digit_in_from_x_next = 1'b1;
      end
      default: digit_in_next = DIGIT_ZERO;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // X stage registers. Operand and field registers load every clock: the issue strobe is the
  // latest signal of D, so it qualifies only the valid bit, which gates every X effect.
  // ---------------------------------------------------------------------------------------
  logic x_valid_q;
  op_e x_op_q;
  logic [REG_IDX_W-1:0] x_rd_idx_q;
  logic [REG_IDX_W-1:0] x_rs_idx_q;
  logic [DIGIT_W-1:0] x_imm_q;
  logic [DIGIT_W-1:0] x_dc_q;
  // ALU a operand: rd, or for a double shift rs, the source of the second written word.
  logic [WORD_W-1:0] x_a_q;
  logic [WORD_W-1:0] x_b_q;
  logic [DIGIT_W-1:0] x_digit_in_q;
  logic x_digit_in_from_x_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      x_valid_q <= 1'b0;
      x_op_q <= OP_NOP;
    end else begin
      x_valid_q <= issue.issue;
      x_op_q <= issue.op;
    end
  end

  always_ff @(posedge clk_i) begin
    x_rd_idx_q <= issue.d_rd;
    x_rs_idx_q <= issue.d_rs;
    x_imm_q <= issue.imm;
    x_dc_q <= issue.dc;
    x_a_q <= (issue.op == OP_SLD || issue.op == OP_SRD) ? rs_seen : rd_seen;
    x_b_q <= alu_b_next;
    x_digit_in_q <= digit_in_next;
    x_digit_in_from_x_q <= digit_in_from_x_next;
  end

  // Architectural state of X: flags, sign nibble and extension digit.
  logic flag_c_q;
  logic flag_z_q;
  logic flag_n_q;
  logic [DIGIT_W-1:0] sign_q;
  logic [DIGIT_W-1:0] x_digit_q;

  // ---------------------------------------------------------------------------------------
  // X stage decode.
  // ---------------------------------------------------------------------------------------
  alu_op_e alu_op;
  logic op_writes_rd;
  logic op_double_shift;
  logic op_updates_flags;
  logic op_updates_sign;
  logic op_defines_carry;
  logic op_defines_negative;
  logic op_x_from_alu;
  logic op_x_clear;
  logic op_subx;
  logic op_key;
  logic op_display;

  always_comb begin
    alu_op = ALU_PASS;
    op_writes_rd = 1'b1;
    op_double_shift = 1'b0;
    op_updates_flags = 1'b1;
    op_updates_sign = 1'b0;
    op_defines_carry = 1'b0;
    op_defines_negative = 1'b0;
    op_x_from_alu = 1'b0;
    op_x_clear = 1'b0;
    op_subx = 1'b0;
    op_key = 1'b0;
    op_display = 1'b0;
    unique case (x_op_q)
      OP_ADD: begin
        alu_op = ALU_ADD;
        op_updates_sign = 1'b1;
        op_defines_carry = 1'b1;
      end
      OP_SUB: begin
        alu_op = ALU_SUB;
        op_updates_sign = 1'b1;
        op_defines_negative = 1'b1;
      end
      OP_CMP: begin
        alu_op = ALU_SUB;
        op_writes_rd = 1'b0;
        op_updates_sign = 1'b1;
        op_defines_negative = 1'b1;
      end
      OP_ADDX: begin
        alu_op = ALU_ADDX;
        op_updates_sign = 1'b1;
        op_defines_carry = 1'b1;
        op_x_from_alu = 1'b1;
      end
      OP_SUBX: begin
        alu_op = ALU_SUBX;
        op_updates_sign = 1'b1;
        op_defines_negative = 1'b1;
        op_x_from_alu = 1'b1;
        op_subx = 1'b1;
      end
      OP_NINE: alu_op = ALU_NINES;
      OP_TEN:  alu_op = ALU_TENS;
      OP_TST:  op_writes_rd = 1'b0;
      OP_CLR:  op_x_clear = 1'b1;
      OP_SHL0, OP_SHLD, OP_SHLX, OP_SHLI: begin
        alu_op = ALU_SHL;
        op_x_from_alu = 1'b1;
      end
      OP_SHR0, OP_SHRD, OP_SHRX, OP_SHRI: begin
        alu_op = ALU_SHR;
        op_x_from_alu = 1'b1;
      end
      OP_SLD: begin
        alu_op = ALU_SHL;
        op_double_shift = 1'b1;
        op_x_from_alu = 1'b1;
      end
      OP_SRD: begin
        alu_op = ALU_SHR;
        op_double_shift = 1'b1;
        op_x_clear = 1'b1;
      end
      OP_KEY:  op_key = 1'b1;
      OP_NOP: begin
        op_writes_rd = 1'b0;
        op_updates_flags = 1'b0;
      end
      OP_DSPS, OP_DSPD: begin
        op_writes_rd = 1'b0;
        op_updates_flags = 1'b0;
        op_display = 1'b1;
      end
      default: ;  // MOV and LDI: ALU_PASS, rd written, flags from the result
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // X stage: ALU and results.
  // ---------------------------------------------------------------------------------------
  logic [WORD_W-1:0] key_word;
  logic [WORD_W-1:0] alu_b;
  logic [DIGIT_W-1:0] alu_digit_in;
  logic [WORD_W-1:0] alu_result;
  logic [DIGIT_W-1:0] alu_x;
  logic [DIGIT_W-1:0] alu_sign;
  logic [WORD_W+DIGIT_W-1:0] alu_formatted;
  logic alu_carry;
  logic alu_zero;
  logic alu_negative;
  logic alu_a_bad;
  logic alu_b_bad;

  // The key code 0..15 as two BCD digits.
  always_comb begin
    key_word = '0;
    if (key.code >= KEY_CODE_TEN) begin
      key_word[DIGIT_W-1:0] = key.code - KEY_CODE_TEN;
      key_word[2*DIGIT_W-1:DIGIT_W] = DIGIT_ONE;
    end else begin
      key_word[DIGIT_W-1:0] = key.code;
    end
  end

  // The key register may change up to the clock of the KEY operation, so its code joins
  // here rather than at capture.
  assign alu_b = op_key ? key_word : x_b_q;
  assign alu_digit_in = x_digit_in_from_x_q ? x_digit_q : x_digit_in_q;

  pcalc_alu #(
      .DIGITS(DIGITS)
  ) u_alu (
      .op_i(alu_op),
      .a_i(x_a_q),
      .b_i(alu_b),
      .x_i(x_digit_q),
      .digit_in_i(alu_digit_in),
      .result_o(alu_result),
      .x_o(alu_x),
      .sign_o(alu_sign),
      .formatted_o(alu_formatted),
      .carry_o(alu_carry),
      .zero_o(alu_zero),
      .negative_o(alu_negative),
      .a_bad_o(alu_a_bad),
      .b_bad_o(alu_b_bad)
  );

  // Unused here: DSPS takes the sign digit from the sign register, and D checked operands.
  logic unused_alu_outputs;
  assign unused_alu_outputs = ^{alu_formatted, alu_a_bad, alu_b_bad};

  logic flag_c_new;
  logic flag_n_new;
  logic subx_kept;
  logic x_flags_update;

  assign flag_c_new = op_defines_carry && alu_carry;
  assign flag_n_new = op_defines_negative && alu_negative;
  // A negative SUBX leaves {X, rd} as they were: the restoring divide's "no load on borrow".
  assign subx_kept = op_subx && alu_negative;
  assign x_flags_update = x_valid_q && op_updates_flags;

  // Write port A: rd. Write port B: rs, the second word of a double shift.
  assign rf.we_a = x_valid_q && op_writes_rd && !subx_kept;
  assign rf.wr_idx_a = x_rd_idx_q;
  assign rf.wr_data_a = alu_result;
  assign rf.we_b = x_valid_q && op_double_shift;
  assign rf.wr_idx_b = x_rs_idx_q;
  assign rf.wr_data_b = (x_op_q == OP_SLD) ? {x_a_q[WORD_W-DIGIT_W-1:0], x_dc_q}
                                           : {x_b_q[DIGIT_W-1:0], x_a_q[WORD_W-1:DIGIT_W]};

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      flag_c_q <= 1'b0;
      flag_z_q <= 1'b0;
      flag_n_q <= 1'b0;
      sign_q <= SIGN_POSITIVE;
      x_digit_q <= DIGIT_ZERO;
    end else if (x_valid_q) begin
      if (op_updates_flags) begin
        flag_c_q <= flag_c_new;
        flag_z_q <= alu_zero;
        flag_n_q <= flag_n_new;
      end
      if (op_updates_sign) begin
        sign_q <= alu_sign;
      end
      if (op_x_clear) begin
        x_digit_q <= DIGIT_ZERO;
      end else if (op_x_from_alu && !subx_kept) begin
        x_digit_q <= alu_x;
      end
    end
  end

  // Flags as the D instruction sees them: X's when X updates flags, else the registers.
  assign issue.flag_c_seen = x_flags_update ? flag_c_new : flag_c_q;
  assign issue.flag_z_seen = x_flags_update ? alu_zero : flag_z_q;
  assign issue.flag_n_seen = x_flags_update ? flag_n_new : flag_n_q;
  // X's N is the N flag as X leaves it, which is also what D sees.
  assign issue.x_negative = issue.flag_n_seen;
  assign issue.flag_c = flag_c_q;
  assign issue.flag_z = flag_z_q;
  assign issue.flag_n = flag_n_q;

  // ---------------------------------------------------------------------------------------
  // KEY and display operations.
  // ---------------------------------------------------------------------------------------
  assign key.take = x_valid_q && op_key;

  logic [DIGIT_W*DISP_DIGITS-1:0] disp_digits;
  logic [DIGIT_W*DISP_DIGITS-1:0] disp_source;

  // Digits at or above DIGITS read as 0: DSPD shows digit 3 as 0 at DIGITS = 3.
  for (genvar digit = 0; digit < DISP_DIGITS; digit++) begin : gen_disp_source
    if (digit < DIGITS) begin : gen_register_digit
      assign disp_source[DIGIT_W*digit+:DIGIT_W] = x_b_q[DIGIT_W*digit+:DIGIT_W];
    end else begin : gen_absent_digit
      assign disp_source[DIGIT_W*digit+:DIGIT_W] = DIGIT_ZERO;
    end
  end

  always_comb begin
    disp_digits = disp_source;
    if (x_op_q == OP_DSPS) begin
      disp_digits[DIGIT_W*DISP_DIGITS-1-:DIGIT_W] = sign_q;
    end
    for (int digit = 0; digit < DISP_DIGITS; digit++) begin
      if (x_imm_q[digit]) begin
        disp_digits[DIGIT_W*digit+:DIGIT_W] = DISP_CODE_BLANK;
      end
    end
  end

  assign disp.we = x_valid_q && op_display;
  assign disp.codes = disp_digits;

endmodule
