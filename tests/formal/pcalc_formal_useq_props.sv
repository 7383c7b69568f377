// pcalc_formal_useq_props: proof obligations of pcalc_useq, bound into it: nothing issues
// while halted or from a faulting D instruction, the return stack holds at most four
// entries, and RUNNING falls the clock after a fault. Each property is one expression.
module pcalc_formal_useq_props
  import pcalc_pkg::STACK_PTR_W;
  import pcalc_pkg::STACK_DEPTH;
(
    input logic                   clk_i,
    input logic                   rst_i,
    input logic                   running,
    input logic                   issue,
    input logic                   d_fault,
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

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    if (rst_i) begin
      fault_running_q <= 1'b0;
    end else begin
      fault_running_q <= d_fault && running;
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
    end
  end

endmodule
