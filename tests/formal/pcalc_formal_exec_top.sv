// pcalc_formal_exec_top: formal harness of pcalc_exec (with the real ALU) and pcalc_regfile.
// The sequencer side of the issue interface, RUNNING, the key register and the host port are
// free inputs, so any instruction stream, operand data and host traffic are covered.
module pcalc_formal_exec_top
  import pcalc_pkg::*;
#(
    parameter int DIGITS = 3
) (
    input  logic                      clk_i,
    input  logic                      rst_i,
    input  logic                      running_i,
    input  logic                      d_valid_i,
    input  logic [     REG_IDX_W-1:0] d_rd_i,
    input  logic [     REG_IDX_W-1:0] d_rs_i,
    input  logic                      issue_i,
    input  op_e                       op_i,
    input  logic [       DIGIT_W-1:0] imm_i,
    input  logic [       DIGIT_W-1:0] dc_i,
    input  logic [       DIGIT_W-1:0] key_code_i,
    input  logic [     REG_IDX_W-1:0] host_reg_idx_i,
    input  logic                      host_half_i,
    input  logic                      host_we_i,
    input  logic [               3:0] host_byte_en_i,
    input  logic [        HOST_W-1:0] host_wdata_i,
    output logic [        HOST_W-1:0] host_rdata_o,
    output logic                      d_rd_bad_o,
    output logic                      d_rs_bad_o,
    output logic [     2*DIGIT_W-1:0] d_rs_digits_o,
    output logic [               3:0] flags_seen_o,
    output logic [               2:0] flags_o,
    output logic                      key_take_o,
    output logic                      disp_we_o,
    output logic [              15:0] disp_codes_o,
    output logic [DIGIT_W*DIGITS-1:0] wr_data_a_o,
    output logic [               3:0] key_unused_o
);

  pcalc_issue_if issue_bus ();
  pcalc_rf_if #(.DIGITS(DIGITS)) rf_bus ();
  pcalc_rf_host_if rf_host_bus ();
  pcalc_key_if key_bus ();
  pcalc_disp_if disp_bus ();

  assign issue_bus.d_valid = d_valid_i;
  assign issue_bus.d_rd = d_rd_i;
  assign issue_bus.d_rs = d_rs_i;
  assign issue_bus.issue = issue_i;
  assign issue_bus.op = op_i;
  assign issue_bus.imm = imm_i;
  assign issue_bus.dc = dc_i;
  assign key_bus.code = key_code_i;
  // The execute unit reads only the key code; the keypad's and host's members are tied off,
  // and brought out so that no member floats.
  assign key_bus.avail = 1'b0;
  assign key_bus.overrun = 1'b0;
  assign key_bus.overrun_clear = 1'b0;
  assign key_bus.discard = 1'b0;
  // The slave drives index, half, lanes and data straight from the bus and raises the write
  // strobe only for an accepted write, so free signals model refused writes too.
  assign rf_host_bus.reg_idx = host_reg_idx_i;
  assign rf_host_bus.half = host_half_i;
  assign rf_host_bus.we = host_we_i;
  assign rf_host_bus.byte_en = host_byte_en_i;
  assign rf_host_bus.wdata = host_wdata_i;

  pcalc_exec #(
      .DIGITS(DIGITS)
  ) u_exec (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .issue(issue_bus),
      .rf   (rf_bus),
      .key  (key_bus),
      .disp (disp_bus)
  );

  pcalc_regfile #(
      .DIGITS(DIGITS)
  ) u_regfile (
      .clk_i(clk_i),
      .rf   (rf_bus),
      .host (rf_host_bus)
  );

  // rd_seen and rs_seen are the execute unit's own names for the D operands after
  // forwarding, which load the X operand registers (fixed for bound checkers).
  pcalc_formal_exec_props #(
      .DIGITS(DIGITS)
  ) u_props (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .running     (running_i),
      .d_valid     (issue_bus.d_valid),
      .d_rd        (issue_bus.d_rd),
      .d_rs        (issue_bus.d_rs),
      .issue       (issue_bus.issue),
      .op          (issue_bus.op),
      .d_rd_bad    (issue_bus.d_rd_bad),
      .d_rs_bad    (issue_bus.d_rs_bad),
      .d_rs_digit0 (issue_bus.d_rs_digit0),
      .d_rs_digit1 (issue_bus.d_rs_digit1),
      .rd_seen     (u_exec.rd_seen),
      .rs_seen     (u_exec.rs_seen),
      .rd_idx_a    (rf_bus.rd_idx_a),
      .rd_data_a   (rf_bus.rd_data_a),
      .rd_idx_b    (rf_bus.rd_idx_b),
      .rd_data_b   (rf_bus.rd_data_b),
      .we_a        (rf_bus.we_a),
      .wr_idx_a    (rf_bus.wr_idx_a),
      .wr_data_a   (rf_bus.wr_data_a),
      .we_b        (rf_bus.we_b),
      .wr_idx_b    (rf_bus.wr_idx_b),
      .wr_data_b   (rf_bus.wr_data_b),
      .host_reg_idx(rf_host_bus.reg_idx),
      .host_half   (rf_host_bus.half),
      .host_we     (rf_host_bus.we),
      .host_byte_en(rf_host_bus.byte_en),
      .host_wdata  (rf_host_bus.wdata),
      .host_rdata  (rf_host_bus.rdata)
  );

  assign host_rdata_o = rf_host_bus.rdata;
  assign d_rd_bad_o = issue_bus.d_rd_bad;
  assign d_rs_bad_o = issue_bus.d_rs_bad;
  assign d_rs_digits_o = {issue_bus.d_rs_digit1, issue_bus.d_rs_digit0};
  assign flags_seen_o = {
    issue_bus.x_negative, issue_bus.flag_n_seen, issue_bus.flag_z_seen, issue_bus.flag_c_seen
  };
  assign flags_o = {issue_bus.flag_n, issue_bus.flag_z, issue_bus.flag_c};
  assign key_take_o = key_bus.take;
  assign disp_we_o = disp_bus.we;
  assign disp_codes_o = disp_bus.codes;
  assign wr_data_a_o = rf_bus.wr_data_a;
  assign key_unused_o = {key_bus.avail, key_bus.overrun, key_bus.overrun_clear, key_bus.discard};

endmodule
