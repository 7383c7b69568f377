// pcalc_useq: micro-program sequencer, fetch (F) and decode (D) stages. Every clock while
// running the D instruction issues into X or is dropped; the next-PC is a late select among
// candidates prepared early, so a branch on forwarded C, Z or N costs no bubble.
module pcalc_useq
  import pcalc_pkg::*;
#(
    // Only the LC_DIGITS load value depends on it.
    parameter int DIGITS = DIGITS_DEFAULT
) (
    input logic clk_i,
    input logic rst_i,
    pcalc_ctrl_if.seq ctrl,
    pcalc_fetch_if.seq fetch,
    pcalc_issue_if.seq issue,
    pcalc_key_if.seq key
);

  localparam logic [DIGIT_W-1:0] DIGIT_MAX_BCD = DIGIT_W'(9);
  localparam logic [DIGIT_W-1:0] DIGIT_ZERO = '0;
  localparam logic [DIGIT_W-1:0] DIGIT_ONE = DIGIT_W'(1);
  localparam logic [LC_W-1:0] LC_ZERO = '0;
  localparam logic [LC_W-1:0] LC_ONE = LC_W'(1);
  localparam logic [STACK_PTR_W-1:0] STACK_EMPTY = '0;
  localparam logic [STACK_PTR_W-1:0] STACK_FULL = STACK_PTR_W'(STACK_DEPTH);
  localparam logic [STACK_PTR_W-1:0] STACK_ONE = STACK_PTR_W'(1);
  localparam logic [PC_W-1:0] PC_ONE = PC_W'(1);
  localparam logic [RSVD_MSB-RSVD_LSB:0] RSVD_ZERO = '0;

  localparam logic [LC_W-1:0] LC_DIGITS_VALUE = LC_W'(DIGITS);

  function automatic logic [DIGIT_W-1:0] bcd_inc(input logic [DIGIT_W-1:0] digit);
    return (digit == DIGIT_MAX_BCD) ? DIGIT_ZERO : digit + DIGIT_ONE;
  endfunction

  function automatic logic [DIGIT_W-1:0] bcd_dec(input logic [DIGIT_W-1:0] digit);
    return (digit == DIGIT_ZERO) ? DIGIT_MAX_BCD : digit - DIGIT_ONE;
  endfunction

  // ---------------------------------------------------------------------------------------
  // State.
  // ---------------------------------------------------------------------------------------
  logic running_q;
  logic step_q;  // the run in progress executes one instruction
  logic d_valid_q;  // D holds an instruction of this run that may still issue
  logic [PC_W-1:0] d_pc_q;  // address of the D instruction; the PC while halted
  logic x_valid;  // an instruction is in X this clock
  logic x_last_q;  // the X instruction ends the run (taken HALT, or the stepped one)
  logic x_done_q;  // the X instruction is a taken HALT
  logic x_inc_nn_q;  // the X instruction counts DC up unless its N is set
  logic x_key_q;  // the X instruction is a KEY operation
  logic [CAUSE_W-1:0] cause_q;
  logic [LC_W-1:0] lc_q;
  logic [DIGIT_W-1:0] dc_q;
  logic [PC_W-1:0] stack_q[STACK_DEPTH];  // entry 0 is the top
  logic [STACK_PTR_W-1:0] stack_count;

  // ---------------------------------------------------------------------------------------
  // D: decode of the instruction register (the program store's output).
  // ---------------------------------------------------------------------------------------
  logic [INSTR_W-1:0] instr;
  logic [OP_MSB-OP_LSB:0] op_field;
  logic [CNT_MSB-CNT_LSB:0] cnt_field;
  logic [NEXT_MSB-NEXT_LSB:0] next_field;
  logic [COND_MSB-COND_LSB:0] cond_field;
  logic [PC_W-1:0] target;
  logic [DIGIT_W-1:0] imm_digit;
  op_e op;
  cnt_e cnt;
  next_e next_op;
  cond_e cond;

  assign instr = fetch.instr;
  assign op_field = instr[OP_MSB:OP_LSB];
  assign cnt_field = instr[CNT_MSB:CNT_LSB];
  assign next_field = instr[NEXT_MSB:NEXT_LSB];
  assign cond_field = instr[COND_MSB:COND_LSB];
  assign target = instr[IMM_MSB:IMM_LSB];
  assign imm_digit = instr[IMM_LSB+DIGIT_W-1:IMM_LSB];
  assign op = op_e'(op_field);
  assign cnt = cnt_e'(cnt_field);
  assign next_op = next_e'(next_field);
  assign cond = cond_e'(cond_field);

  logic encoding_bad;
  logic op_double_shift;
  logic op_reads_rd;
  logic op_reads_rs;
  logic cnt_reads_rs;
  logic imm_digit_used;

  assign op_double_shift = (op == OP_SLD) || (op == OP_SRD);
  assign encoding_bad = (op_field > OP_LAST_DEFINED)
      || (cnt_field > CNT_LAST_DEFINED)
      || (next_field > NEXT_LAST_DEFINED)
      || (cond_field > COND_LAST_DEFINED)
      || (instr[RSVD_MSB:RSVD_LSB] != RSVD_ZERO)
      || (op_double_shift && (instr[RD_MSB:RD_LSB] == instr[RS_MSB:RS_LSB]));

  always_comb begin
    op_reads_rd = 1'b0;
    op_reads_rs = 1'b1;
    unique case (op)
      OP_ADD, OP_SUB, OP_CMP, OP_ADDX, OP_SUBX, OP_SLD, OP_SRD: op_reads_rd = 1'b1;
      OP_NOP, OP_LDI, OP_CLR, OP_KEY: op_reads_rs = 1'b0;
      default: ;
    endcase
  end

  assign cnt_reads_rs = (cnt == CNT_DC_RS0) || (cnt == CNT_DC_RS1)
      || (cnt == CNT_LCD_DCRS0) || (cnt == CNT_LCDEC_DCRS1);
  assign imm_digit_used = (op == OP_LDI) || (op == OP_SHLI) || (op == OP_SHRI)
      || (cnt == CNT_DC_IMM);

  // ---------------------------------------------------------------------------------------
  // D: counters as this instruction leaves them.
  // ---------------------------------------------------------------------------------------
  logic x_dc_inc;
  logic [DIGIT_W-1:0] dc_seen;
  logic [DIGIT_W-1:0] dc_next;
  logic [LC_W-1:0] lc_next;
  logic lc_zero_after;
  logic dc_zero_after;

  // X commits DC_INC_NN from its own N, one clock after the D instruction would have.
  assign x_dc_inc = x_valid && x_inc_nn_q && !issue.x_negative;
  assign dc_seen  = x_dc_inc ? bcd_inc(dc_q) : dc_q;

  always_comb begin
    unique case (cnt)
      CNT_LC_DIGITS, CNT_LCD_DCCLR, CNT_LCD_DCRS0: lc_next = LC_DIGITS_VALUE;
      CNT_LC_DEC, CNT_LCDEC_DCCLR, CNT_LCDEC_DCRS1: begin
        lc_next = (lc_q == LC_ZERO) ? LC_ZERO : lc_q - LC_ONE;
      end
      CNT_LC_IMM: lc_next = target;
      default: lc_next = lc_q;
    endcase
  end

  always_comb begin
    unique case (cnt)
      CNT_DC_CLEAR, CNT_LCD_DCCLR, CNT_LCDEC_DCCLR: dc_next = DIGIT_ZERO;
      CNT_DC_RS0, CNT_LCD_DCRS0: dc_next = issue.d_rs_digit0;
      CNT_DC_RS1, CNT_LCDEC_DCRS1: dc_next = issue.d_rs_digit1;
      CNT_DC_INC: dc_next = bcd_inc(dc_seen);
      CNT_DC_DEC: dc_next = bcd_dec(dc_seen);
      CNT_DC_IMM: dc_next = imm_digit;
      default: dc_next = dc_seen;  // DC_INC_NN counts in X, so D sees it unchanged
    endcase
  end

  assign lc_zero_after = (lc_next == LC_ZERO);
  assign dc_zero_after = (dc_next == DIGIT_ZERO);

  // ---------------------------------------------------------------------------------------
  // D: condition. The field decodes to one-hot selects early; the forwarded flags, the DC
  // digit of a forwarded rs and the zero tests arrive late and meet only an AND-OR.
  // ---------------------------------------------------------------------------------------
  logic key_seen;
  logic cond_true;

  // A KEY operation in X takes the key at the end of this clock.
  assign key_seen = key.avail && !(x_valid && x_key_q);

  always_comb begin
    unique case (cond)
      COND_ALWAYS: cond_true = 1'b1;
      COND_C: cond_true = issue.flag_c_seen;
      COND_NC: cond_true = !issue.flag_c_seen;
      COND_Z: cond_true = issue.flag_z_seen;
      COND_NZ: cond_true = !issue.flag_z_seen;
      COND_N: cond_true = issue.flag_n_seen;
      COND_NN: cond_true = !issue.flag_n_seen;
      COND_LCZ: cond_true = lc_zero_after;
      COND_LCNZ: cond_true = !lc_zero_after;
      COND_DCZ: cond_true = dc_zero_after;
      COND_DCNZ: cond_true = !dc_zero_after;
      COND_KEY: cond_true = key_seen;
      COND_NKEY: cond_true = !key_seen;
      default: cond_true = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // D: next-address operation, faults and issue.
  // ---------------------------------------------------------------------------------------
  logic is_branch;  // BR, CALL or RET: taken goes to the alternate address
  logic is_call;
  logic is_ret;
  logic is_tw;
  logic is_halt;
  logic is_trap;
  logic branch_taken;
  logic call_taken;
  logic ret_taken;
  logic halt_taken;
  logic trap_taken;
  logic stack_fault;
  logic bad_opcode;
  logic operand_invalid;
  logic d_fault;
  logic stop_accept;
  logic d_issue;

  assign is_call = (next_op == NEXT_CALL);
  assign is_ret = (next_op == NEXT_RET);
  assign is_branch = (next_op == NEXT_BR) || is_call || is_ret;
  assign is_tw = (next_op == NEXT_TW);
  assign is_halt = (next_op == NEXT_HALT);
  assign is_trap = (next_op == NEXT_TRAP);

  assign branch_taken = is_branch && cond_true;
  assign call_taken = is_call && cond_true;
  assign ret_taken = is_ret && cond_true;
  assign halt_taken = is_halt && cond_true;
  assign trap_taken = is_trap && cond_true;

  assign stack_fault = (call_taken && (stack_count == STACK_FULL))
      || (ret_taken && (stack_count == STACK_EMPTY));
  assign bad_opcode = encoding_bad || stack_fault;
  assign operand_invalid = (op_reads_rd && issue.d_rd_bad)
      || ((op_reads_rs || cnt_reads_rs) && issue.d_rs_bad)
      || (imm_digit_used && (imm_digit > DIGIT_MAX_BCD));
  assign d_fault = d_valid_q && (bad_opcode || operand_invalid || trap_taken);
  assign stop_accept = running_q && ctrl.stop;
  assign d_issue = d_valid_q && !d_fault && !stop_accept;

  // ---------------------------------------------------------------------------------------
  // F: next-PC late select. Every candidate is ready from flops and the instruction word;
  // the late terms (condition, LC zero) only pick one of three.
  // ---------------------------------------------------------------------------------------
  logic run_accept;
  logic [PC_W-1:0] seq_addr;  // PC + 1 while running; entry or PC when a run starts
  logic [PC_W-1:0] alt_addr;  // TARGET, or the stack top for RET
  logic sel_alt;
  logic sel_repeat;

  assign run_accept = !running_q && (ctrl.start || ctrl.step || ctrl.cont);
  assign seq_addr = running_q ? d_pc_q + PC_ONE : (ctrl.start ? ctrl.entry : d_pc_q);
  assign alt_addr = is_ret ? stack_q[0] : target;

  assign sel_repeat = d_valid_q && is_tw && !lc_zero_after && cond_true;
  assign sel_alt = d_valid_q && (branch_taken || (is_tw && !lc_zero_after && !cond_true));

  always_comb begin
    fetch.addr = seq_addr;
    if (sel_alt) begin
      fetch.addr = alt_addr;
    end else if (sel_repeat) begin
      fetch.addr = d_pc_q;
    end
  end

  // The store is the sequencer's for the whole run; a fetch that the D instruction does not
  // issue for is harmless, as d_pc_q does not follow it.
  assign fetch.en = running_q || run_accept;

  // ---------------------------------------------------------------------------------------
  // Run control, PC and causes.
  // ---------------------------------------------------------------------------------------
  logic run_end;
  logic [CAUSE_W-1:0] cause_set;

  assign run_end = (x_valid && x_last_q) || d_fault || stop_accept;

  // One cause per halt, in the specification's priority order. A STOP that meets a halt
  // already under way (a HALT or the stepped instruction in X, or a fault) sets nothing.
  always_comb begin
    cause_set = '0;
    if (x_valid && x_done_q) begin
      cause_set[CAUSE_DONE] = 1'b1;
    end else if (d_valid_q && bad_opcode) begin
      cause_set[CAUSE_BAD_OPCODE] = 1'b1;
    end else if (d_valid_q && operand_invalid) begin
      cause_set[CAUSE_INVALID] = 1'b1;
    end else if (d_valid_q && trap_taken) begin
      cause_set[CAUSE_DIV_ZERO] = 1'b1;
    end else if (stop_accept && d_valid_q) begin
      cause_set[CAUSE_STOPPED] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      running_q <= 1'b0;
      step_q <= 1'b0;
      d_valid_q <= 1'b0;
      d_pc_q <= '0;
      x_valid <= 1'b0;
      x_last_q <= 1'b0;
      x_done_q <= 1'b0;
      x_inc_nn_q <= 1'b0;
      x_key_q <= 1'b0;
      cause_q <= '0;
    end else begin
      if (run_accept) begin
        running_q <= 1'b1;
        step_q <= ctrl.step && !ctrl.start;
        d_valid_q <= 1'b1;
        d_pc_q <= fetch.addr;
      end else if (running_q) begin
        running_q <= !run_end;
        d_valid_q <= d_issue && !halt_taken && !step_q;
        if (d_issue) begin
          d_pc_q <= fetch.addr;
        end
      end
      x_valid <= d_issue;
      x_last_q <= d_issue && (halt_taken || step_q);
      x_done_q <= d_issue && halt_taken;
      x_inc_nn_q <= d_issue && (cnt == CNT_DC_INC_NN);
      x_key_q <= d_issue && (op == OP_KEY);
      if (run_accept && ctrl.start) begin
        cause_q <= cause_set;
      end else begin
        cause_q <= (cause_q & ~ctrl.cause_clear) | cause_set;
      end
    end
  end

  // LC, DC and the return stack change at issue; DC also when X commits DC_INC_NN.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      lc_q <= '0;
      dc_q <= '0;
      stack_count <= STACK_EMPTY;
    end else begin
      if (d_issue) begin
        lc_q <= lc_next;
        dc_q <= dc_next;
      end else begin
        dc_q <= dc_seen;
      end
      if (run_accept && ctrl.start) begin
        stack_count <= STACK_EMPTY;
      end else if (d_issue && call_taken) begin
        stack_count <= stack_count + STACK_ONE;
      end else if (d_issue && ret_taken) begin
        stack_count <= stack_count - STACK_ONE;
      end
    end
  end

  // Stack entries are data: only stack_count says which are live.
  always_ff @(posedge clk_i) begin
    if (d_issue && call_taken) begin
      stack_q[0] <= d_pc_q + PC_ONE;
      for (int entry = 1; entry < STACK_DEPTH; entry++) begin
        stack_q[entry] <= stack_q[entry-1];
      end
    end else if (d_issue && ret_taken) begin
      for (int entry = 0; entry < STACK_DEPTH - 1; entry++) begin
        stack_q[entry] <= stack_q[entry+1];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs.
  // ---------------------------------------------------------------------------------------
  assign issue.d_valid = d_valid_q;
  assign issue.d_rd = instr[RD_MSB:RD_LSB];
  assign issue.d_rs = instr[RS_MSB:RS_LSB];
  assign issue.issue = d_issue;
  assign issue.op = op;
  assign issue.imm = imm_digit;
  assign issue.dc = dc_seen;

  assign ctrl.running = running_q;
  assign ctrl.pc = d_pc_q;
  assign ctrl.cause = cause_q;
  assign ctrl.flag_c = issue.flag_c;
  assign ctrl.flag_z = issue.flag_z;
  assign ctrl.flag_n = issue.flag_n;

endmodule
