// pcalc_formal_useq_top: formal harness of pcalc_useq. The host commands, the instruction
// word, the execute unit's operand checks and flags and the key register are free inputs,
// so any program and any operand data are covered; the bind below adds the obligations.
module pcalc_formal_useq_top
  import pcalc_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_i,
    input  logic                 start_i,
    input  logic [     PC_W-1:0] entry_i,
    input  logic                 cont_i,
    input  logic                 step_i,
    input  logic                 stop_i,
    input  logic [  CAUSE_W-1:0] cause_clear_i,
    input  logic [  INSTR_W-1:0] instr_i,
    input  logic                 d_rd_bad_i,
    input  logic                 d_rs_bad_i,
    input  logic [  DIGIT_W-1:0] d_rs_digit0_i,
    input  logic [  DIGIT_W-1:0] d_rs_digit1_i,
    input  logic                 flag_c_seen_i,
    input  logic                 flag_z_seen_i,
    input  logic                 flag_n_seen_i,
    input  logic                 x_negative_i,
    input  logic                 flag_c_i,
    input  logic                 flag_z_i,
    input  logic                 flag_n_i,
    input  logic                 key_avail_i,
    output logic                 running_o,
    output logic [     PC_W-1:0] pc_o,
    output logic [  CAUSE_W-1:0] cause_o,
    output logic [          2:0] flags_o,
    output logic                 fetch_en_o,
    output logic [     PC_W-1:0] fetch_addr_o,
    output logic                 d_valid_o,
    output logic [REG_IDX_W-1:0] d_rd_o,
    output logic [REG_IDX_W-1:0] d_rs_o,
    output logic                 issue_o,
    output op_e                  op_o,
    output logic [  DIGIT_W-1:0] imm_o,
    output logic [  DIGIT_W-1:0] dc_o,
    output logic [          4:0] key_unused_o
);

  pcalc_ctrl_if ctrl_bus ();
  pcalc_fetch_if fetch_bus ();
  pcalc_issue_if issue_bus ();
  pcalc_key_if key_bus ();

  assign ctrl_bus.start = start_i;
  assign ctrl_bus.entry = entry_i;
  assign ctrl_bus.cont = cont_i;
  assign ctrl_bus.step = step_i;
  assign ctrl_bus.stop = stop_i;
  assign ctrl_bus.cause_clear = cause_clear_i;
  assign fetch_bus.instr = instr_i;
  assign issue_bus.d_rd_bad = d_rd_bad_i;
  assign issue_bus.d_rs_bad = d_rs_bad_i;
  assign issue_bus.d_rs_digit0 = d_rs_digit0_i;
  assign issue_bus.d_rs_digit1 = d_rs_digit1_i;
  assign issue_bus.flag_c_seen = flag_c_seen_i;
  assign issue_bus.flag_z_seen = flag_z_seen_i;
  assign issue_bus.flag_n_seen = flag_n_seen_i;
  assign issue_bus.x_negative = x_negative_i;
  assign issue_bus.flag_c = flag_c_i;
  assign issue_bus.flag_z = flag_z_i;
  assign issue_bus.flag_n = flag_n_i;
  assign key_bus.avail = key_avail_i;
  // The sequencer reads only KEY_AVAIL; the other members are tied off and brought out so
  // that no member floats.
  assign key_bus.code = '0;
  assign key_bus.overrun = 1'b0;
  assign key_bus.take = 1'b0;
  assign key_bus.overrun_clear = 1'b0;
  assign key_bus.discard = 1'b0;

  pcalc_useq u_useq (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .ctrl (ctrl_bus),
      .fetch(fetch_bus),
      .issue(issue_bus),
      .key  (key_bus)
  );

  assign running_o = ctrl_bus.running;
  assign pc_o = ctrl_bus.pc;
  assign cause_o = ctrl_bus.cause;
  assign flags_o = {ctrl_bus.flag_n, ctrl_bus.flag_z, ctrl_bus.flag_c};
  assign fetch_en_o = fetch_bus.en;
  assign fetch_addr_o = fetch_bus.addr;
  assign d_valid_o = issue_bus.d_valid;
  assign d_rd_o = issue_bus.d_rd;
  assign d_rs_o = issue_bus.d_rs;
  assign issue_o = issue_bus.issue;
  assign op_o = issue_bus.op;
  assign imm_o = issue_bus.imm;
  assign dc_o = issue_bus.dc;
  assign key_unused_o = {
    key_bus.discard, key_bus.overrun_clear, key_bus.take, key_bus.overrun, |key_bus.code
  };

endmodule

// d_fault and stack_count are the sequencer's own names (fixed for bound checkers); the
// instruction word is the store's output, which is the D instruction.
bind pcalc_useq pcalc_formal_useq_props u_formal_useq_props (
    .clk_i          (clk_i),
    .rst_i          (rst_i),
    .running        (ctrl.running),
    .cause          (ctrl.cause),
    .issue          (issue.issue),
    .d_valid        (issue.d_valid),
    .instr_fields   (fetch.instr[pcalc_pkg::INSTR_W-1:pcalc_pkg::RSVD_LSB]),
    .instr_digit_imm(fetch.instr[pcalc_pkg::DIGIT_W-1:0]),
    .d_rd_bad       (issue.d_rd_bad),
    .d_rs_bad       (issue.d_rs_bad),
    .d_fault        (d_fault),
    .stack_count    (stack_count)
);
