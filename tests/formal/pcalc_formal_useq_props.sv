// pcalc_formal_useq_props: proof obligations of pcalc_useq, bound into it: nothing issues
// while halted or from a faulting D instruction, the return stack holds at most four
// entries, RUNNING falls the clock after a fault; and, from the instruction word decoded by
// the specification's tables rather than the sequencer's d_fault, no undefined encoding, used
// digit immediate over 9 or operand flagged non-BCD issues, and an undefined encoding in D
// halts with BAD_OPCODE. Each property is one expression.
module pcalc_formal_useq_props
  import pcalc_pkg::STACK_PTR_W;
  import pcalc_pkg::STACK_DEPTH;
  import pcalc_pkg::INSTR_W;
  import pcalc_pkg::RSVD_LSB;
  import pcalc_pkg::DIGIT_W;
  import pcalc_pkg::CAUSE_W;
  import pcalc_pkg::CAUSE_BAD_OPCODE;
(
    input logic clk_i,
    input logic rst_i,
    input logic running,
    input logic [CAUSE_W-1:0] cause,
    input logic issue,
    input logic d_valid,
    input logic [INSTR_W-1:RSVD_LSB] instr_fields,  // the D instruction word without IMM
    input logic [DIGIT_W-1:0] instr_digit_imm,  // its IMM[3:0]; IMM[7:4] has no fault condition
    input logic d_rd_bad,  // rd from the register file is not BCD
    input logic d_rs_bad,  // rs from the register file is not BCD
    input logic d_fault,
    input logic [STACK_PTR_W-1:0] stack_count
);

  localparam logic [STACK_PTR_W-1:0] STACK_FULL = STACK_PTR_W'(STACK_DEPTH);

  // The solver starts every register at any value except this one, so the first clock is
  // in reset and the proof covers every state reachable from reset. The initial value is
  // the formal start state, which a reset cannot give.
  /* verilator lint_off PROCASSINIT */
  logic past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic fault_running_q;  // a D instruction faulted while running in the last clock
  logic undefined_in_d_q;  // D held an undefined encoding while running in the last clock
  logic undefined_op;
  logic undefined_cnt;
  logic undefined_next;
  logic undefined_cond;
  logic reserved_bits;
  logic double_shift_same;
  logic digit_imm_over_nine;
  logic undefined_encoding;
  logic reads_rd;
  logic reads_rs;

  pcalc_spec_fault_decode u_spec_decode (
      .fields             (instr_fields),
      .digit_imm          (instr_digit_imm),
      .undefined_op       (undefined_op),
      .undefined_cnt      (undefined_cnt),
      .undefined_next     (undefined_next),
      .undefined_cond     (undefined_cond),
      .reserved_bits      (reserved_bits),
      .double_shift_same  (double_shift_same),
      .digit_imm_over_nine(digit_imm_over_nine),
      .undefined_encoding (undefined_encoding),
      .reads_rd           (reads_rd),
      .reads_rs           (reads_rs)
  );

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    if (rst_i) begin
      fault_running_q  <= 1'b0;
      undefined_in_d_q <= 1'b0;
    end else begin
      fault_running_q  <= d_fault && running;
      undefined_in_d_q <= d_valid && running && undefined_encoding;
    end
  end

  always_comb begin
    if (!past_valid_q) begin
      m_reset_first : assume (rst_i);
    end
    if (!rst_i) begin
      p_no_issue_halted : assert (!(issue && !running));
      p_no_issue_on_fault : assert (!(issue && d_fault));
      p_stack_count_max : assert (stack_count <= STACK_FULL);
      p_fault_halts : assert (!(fault_running_q && running));
      p_no_issue_undefined_op : assert (!(issue && undefined_op));
      p_no_issue_undefined_cnt : assert (!(issue && undefined_cnt));
      p_no_issue_undefined_next : assert (!(issue && undefined_next));
      p_no_issue_undefined_cond : assert (!(issue && undefined_cond));
      p_no_issue_reserved_bits : assert (!(issue && reserved_bits));
      p_no_issue_double_shift_same : assert (!(issue && double_shift_same));
      p_no_issue_digit_imm_over_nine : assert (!(issue && digit_imm_over_nine));
      p_no_issue_rd_not_bcd : assert (!(issue && reads_rd && d_rd_bad));
      p_no_issue_rs_not_bcd : assert (!(issue && reads_rs && d_rs_bad));
      // BAD_OPCODE outranks every other cause, and a STOP meeting a fault sets nothing more.
      p_undefined_halts_bad_opcode :
      assert (!(undefined_in_d_q && (running || !cause[CAUSE_BAD_OPCODE])));
    end
  end

endmodule
