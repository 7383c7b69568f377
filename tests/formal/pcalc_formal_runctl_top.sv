// pcalc_formal_runctl_top: formal harness of pcalc_useq and pcalc_wb_slave wired as in
// pundit_calc, through one pcalc_ctrl_if. The bus, the instruction word, the execute unit's
// checks and flags, KEY_AVAIL and the store and register-file read data are free inputs.
module pcalc_formal_runctl_top
  import pcalc_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_i,
    input  logic [         11:2] wb_adr_i,
    input  logic [          3:0] wb_sel_i,
    input  logic                 wb_cyc_i,
    input  logic                 wb_stb_i,
    input  logic                 wb_we_i,
    input  logic [         31:0] wb_dat_i,
    input  logic [  INSTR_W-1:0] instr_i,
    input  logic [  INSTR_W-1:0] pstore_rdata_i,
    input  logic [         31:0] rf_rdata_i,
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
    input  logic [  DIGIT_W-1:0] key_code_i,
    input  logic                 key_overrun_i,
    output logic [         31:0] wb_dat_o,
    output logic                 wb_ack_o,
    output logic                 wb_err_o,
    output logic                 irq_o,
    output logic                 fetch_en_o,
    output logic [     PC_W-1:0] fetch_addr_o,
    output logic                 pstore_req_o,
    output logic                 pstore_we_o,
    output logic [     PC_W-1:0] pstore_addr_o,
    output logic [  INSTR_W-1:0] pstore_wdata_o,
    output logic [REG_IDX_W-1:0] rf_reg_idx_o,
    output logic                 rf_half_o,
    output logic [          3:0] rf_byte_en_o,
    output logic [         31:0] rf_wdata_o,
    output logic [  DIGIT_W-1:0] imm_o,
    output logic [  DIGIT_W-1:0] dc_o,
    output logic                 overrun_clear_o,
    output logic                 key_discard_o,
    output logic                 key_take_o
);

  pcalc_ctrl_if ctrl_bus ();
  pcalc_fetch_if fetch_bus ();
  pcalc_pstore_host_if pstore_host_bus ();
  pcalc_rf_host_if rf_host_bus ();
  pcalc_issue_if issue_bus ();
  pcalc_key_if key_bus ();

  assign fetch_bus.instr = instr_i;
  assign pstore_host_bus.rdata = pstore_rdata_i;
  assign rf_host_bus.rdata = rf_rdata_i;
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
  assign key_bus.code = key_code_i;
  assign key_bus.overrun = key_overrun_i;
  // The take is the execute unit's: tied off, and brought out so that no member floats.
  assign key_bus.take = 1'b0;

  pcalc_wb_slave u_wb_slave (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .wb_adr_i(wb_adr_i),
      .wb_sel_i(wb_sel_i),
      .wb_cyc_i(wb_cyc_i),
      .wb_stb_i(wb_stb_i),
      .wb_we_i (wb_we_i),
      .wb_dat_i(wb_dat_i),
      .wb_dat_o(wb_dat_o),
      .wb_ack_o(wb_ack_o),
      .wb_err_o(wb_err_o),
      .irq_o   (irq_o),
      .ctrl    (ctrl_bus),
      .pstore  (pstore_host_bus),
      .rf      (rf_host_bus),
      .key     (key_bus)
  );

  pcalc_useq u_useq (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .ctrl (ctrl_bus),
      .fetch(fetch_bus),
      .issue(issue_bus),
      .key  (key_bus)
  );

  // The same signals, by the same interface members, that the execute-stage harness takes
  // as free inputs: RUNNING, the issue strobe, D valid, the D operand indices and the
  // operation, and the register-file host write strobe.
  pcalc_formal_runctl_props u_props (
      .clk_i  (clk_i),
      .rst_i  (rst_i),
      .running(ctrl_bus.running),
      .issue  (issue_bus.issue),
      .d_valid(issue_bus.d_valid),
      .d_rd   (issue_bus.d_rd),
      .d_rs   (issue_bus.d_rs),
      .op     (issue_bus.op),
      .host_we(rf_host_bus.we)
  );

  assign fetch_en_o = fetch_bus.en;
  assign fetch_addr_o = fetch_bus.addr;
  assign pstore_req_o = pstore_host_bus.req;
  assign pstore_we_o = pstore_host_bus.we;
  assign pstore_addr_o = pstore_host_bus.addr;
  assign pstore_wdata_o = pstore_host_bus.wdata;
  assign rf_reg_idx_o = rf_host_bus.reg_idx;
  assign rf_half_o = rf_host_bus.half;
  assign rf_byte_en_o = rf_host_bus.byte_en;
  assign rf_wdata_o = rf_host_bus.wdata;
  assign imm_o = issue_bus.imm;
  assign dc_o = issue_bus.dc;
  assign overrun_clear_o = key_bus.overrun_clear;
  assign key_discard_o = key_bus.discard;
  assign key_take_o = key_bus.take;

endmodule
