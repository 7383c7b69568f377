// pcalc_exec_formal_twins: the execute-stage and register-file proofs (tests/formal/exec.sby)
// again as concurrent assertions on the real block, with the same shadow register file, plus
// the sequencer and slave promises that the proofs assume.
module pcalc_exec_formal_twins
  import pcalc_pkg::*;
#(
    parameter int DIGITS = DIGITS_DEFAULT
) (
    input logic clk_i,
    input logic rst_i,
    input logic running,
    input logic d_valid,
    input logic [REG_IDX_W-1:0] d_rd,
    input logic [REG_IDX_W-1:0] d_rs,
    input logic issue,
    input op_e op,
    input logic d_rd_bad,
    input logic d_rs_bad,
    input logic [DIGIT_W-1:0] d_rs_digit0,
    input logic [DIGIT_W-1:0] d_rs_digit1,
    input logic [DIGIT_W*DIGITS-1:0] rd_seen,  // rd as D passes it to the X stage
    input logic [DIGIT_W*DIGITS-1:0] rs_seen,  // rs likewise
    input logic [REG_IDX_W-1:0] rd_idx_a,
    input logic [DIGIT_W*DIGITS-1:0] rd_data_a,
    input logic [REG_IDX_W-1:0] rd_idx_b,
    input logic [DIGIT_W*DIGITS-1:0] rd_data_b,
    input logic we_a,
    input logic [REG_IDX_W-1:0] wr_idx_a,
    input logic [DIGIT_W*DIGITS-1:0] wr_data_a,
    input logic we_b,
    input logic [REG_IDX_W-1:0] wr_idx_b,
    input logic [DIGIT_W*DIGITS-1:0] wr_data_b,
    input logic [REG_IDX_W-1:0] host_reg_idx,
    input logic host_half,
    input logic host_we,
    input logic [3:0] host_byte_en,
    input logic [HOST_W-1:0] host_wdata,
    input logic [HOST_W-1:0] host_rdata
);

  // The shadow register file and its comparisons, shared with the proof.
  logic rd_mismatch;
  logic rs_mismatch;
  logic rs_digits_mismatch;
  logic rd_check_wrong;
  logic rs_check_wrong;
  logic reads_mismatch;

  pcalc_exec_shadow #(
      .DIGITS(DIGITS)
  ) u_shadow (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .d_rd(d_rd),
      .d_rs(d_rs),
      .d_rd_bad(d_rd_bad),
      .d_rs_bad(d_rs_bad),
      .d_rs_digit0(d_rs_digit0),
      .d_rs_digit1(d_rs_digit1),
      .rd_seen(rd_seen),
      .rs_seen(rs_seen),
      .rd_idx_a(rd_idx_a),
      .rd_data_a(rd_data_a),
      .rd_idx_b(rd_idx_b),
      .rd_data_b(rd_data_b),
      .we_a(we_a),
      .wr_idx_a(wr_idx_a),
      .wr_data_a(wr_data_a),
      .we_b(we_b),
      .wr_idx_b(wr_idx_b),
      .wr_data_b(wr_data_b),
      .host_reg_idx(host_reg_idx),
      .host_half(host_half),
      .host_we(host_we),
      .host_byte_en(host_byte_en),
      .host_wdata(host_wdata),
      .host_rdata(host_rdata),
      .rd_mismatch(rd_mismatch),
      .rs_mismatch(rs_mismatch),
      .rs_digits_mismatch(rs_digits_mismatch),
      .rd_check_wrong(rd_check_wrong),
      .rs_check_wrong(rs_check_wrong),
      .reads_mismatch(reads_mismatch)
  );

  logic d_stage;
  logic double_shift;

  assign d_stage = running && d_valid;
  assign double_shift = (op == OP_SLD) || (op == OP_SRD);

  a_exec_issue_running :
  assert property (@(posedge clk_i) disable iff (rst_i) issue |-> running && d_valid)
  else $error("issue without a valid D instruction while running");

  a_exec_double_shift_distinct :
  assert property (@(posedge clk_i) disable iff (rst_i) issue && double_shift |-> d_rd != d_rs)
  else $error("a double shift naming one register as RD and RS issued");

  a_exec_x_running :
  assert property (@(posedge clk_i) disable iff (rst_i) issue |=> running)
  else $error("RUNNING fell with an instruction in X");

  a_exec_host_write_halted :
  assert property (@(posedge clk_i) disable iff (rst_i) host_we |-> !running)
  else $error("host register write while running");

  a_exec_fwd_rd :
  assert property (@(posedge clk_i) disable iff (rst_i) d_stage |-> !rd_mismatch)
  else $error("D operand rd differs from the architectural register");

  a_exec_fwd_rs :
  assert property (@(posedge clk_i) disable iff (rst_i) d_stage |-> !rs_mismatch)
  else $error("D operand rs differs from the architectural register");

  a_exec_rs_digits :
  assert property (@(posedge clk_i) disable iff (rst_i) d_stage |-> !rs_digits_mismatch)
  else $error("rs digits 0 and 1 seen by the decode differ from the architectural register");

  a_exec_rd_bcd_check :
  assert property (@(posedge clk_i) disable iff (rst_i) d_stage |-> !rd_check_wrong)
  else $error("rd BCD check does not match the register-file value");

  a_exec_rs_bcd_check :
  assert property (@(posedge clk_i) disable iff (rst_i) d_stage |-> !rs_check_wrong)
  else $error("rs BCD check does not match the register-file value");

  a_exec_host_refused :
  assert property (@(posedge clk_i) disable iff (rst_i) !host_we |=> !reads_mismatch)
  else $error("a register changed without a committed write");

  a_exec_host_accepted :
  assert property (@(posedge clk_i) disable iff (rst_i) host_we |=> !reads_mismatch)
  else $error("a host register write changed other than its selected digits");

endmodule
