// pcalc_useq_checker: sequencer invariants: nothing issues while halted or when the decode
// stage faults, a fault halts with no register write after it, the return stack stays in range.
module pcalc_useq_checker
  import pcalc_pkg::STACK_PTR_W;
  import pcalc_pkg::STACK_DEPTH;
(
    input logic                   clk_i,
    input logic                   rst_i,
    input logic                   running,
    input logic                   issue,
    input logic                   x_valid,
    input logic                   d_fault,
    input logic [STACK_PTR_W-1:0] stack_count,
    input logic                   rf_we_a,
    input logic                   rf_we_b
);

  a_no_issue_halted :
  assert property (@(posedge clk_i) disable iff (rst_i) !running |-> !issue);

  a_no_issue_on_fault :
  assert property (@(posedge clk_i) disable iff (rst_i) d_fault |-> !issue);

  // The instruction in X completes at the fault edge; the faulting one never writes.
  a_no_write_after_fault :
  assert property (@(posedge clk_i) disable iff (rst_i) d_fault |=> !(rf_we_a || rf_we_b));

  a_fault_halts :
  assert property (@(posedge clk_i) disable iff (rst_i) d_fault && running |=> !running);

  // Only an issued instruction reaches X, and only while running.
  a_x_after_issue :
  assert property (@(posedge clk_i) disable iff (rst_i) x_valid |-> $past(issue));

  a_stack_in_range :
  assert property (@(posedge clk_i) disable iff (rst_i) stack_count <= STACK_PTR_W'(STACK_DEPTH));

endmodule
