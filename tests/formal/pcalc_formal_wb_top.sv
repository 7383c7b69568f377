// pcalc_formal_wb_top: formal harness of pcalc_wb_slave. The bus, the sequencer's status and
// the read data of the store, register file and key register are free inputs (the master may
// drop CYC at any clock); the bind below puts the proof obligations inside the slave.
module pcalc_formal_wb_top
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
    input  logic                 running_i,
    input  logic [     PC_W-1:0] pc_i,
    input  logic [  CAUSE_W-1:0] cause_i,
    input  logic                 flag_c_i,
    input  logic                 flag_z_i,
    input  logic                 flag_n_i,
    input  logic [  INSTR_W-1:0] pstore_rdata_i,
    input  logic [         31:0] rf_rdata_i,
    input  logic                 key_avail_i,
    input  logic [  DIGIT_W-1:0] key_code_i,
    input  logic                 key_overrun_i,
    output logic [         31:0] wb_dat_o,
    output logic                 wb_ack_o,
    output logic                 wb_err_o,
    output logic                 irq_o,
    output logic                 start_o,
    output logic [     PC_W-1:0] entry_o,
    output logic                 cont_o,
    output logic                 step_o,
    output logic                 stop_o,
    output logic [  CAUSE_W-1:0] cause_clear_o,
    output logic                 pstore_req_o,
    output logic                 pstore_we_o,
    output logic [     PC_W-1:0] pstore_addr_o,
    output logic [  INSTR_W-1:0] pstore_wdata_o,
    output logic [REG_IDX_W-1:0] rf_reg_idx_o,
    output logic                 rf_half_o,
    output logic                 rf_we_o,
    output logic [          3:0] rf_byte_en_o,
    output logic [         31:0] rf_wdata_o,
    output logic                 overrun_clear_o,
    output logic                 key_discard_o,
    output logic                 key_take_o
);

  pcalc_ctrl_if ctrl_bus ();
  pcalc_pstore_host_if pstore_host_bus ();
  pcalc_rf_host_if rf_host_bus ();
  pcalc_key_if key_bus ();

  assign ctrl_bus.running = running_i;
  assign ctrl_bus.pc = pc_i;
  assign ctrl_bus.cause = cause_i;
  assign ctrl_bus.flag_c = flag_c_i;
  assign ctrl_bus.flag_z = flag_z_i;
  assign ctrl_bus.flag_n = flag_n_i;
  assign pstore_host_bus.rdata = pstore_rdata_i;
  assign rf_host_bus.rdata = rf_rdata_i;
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

  assign start_o = ctrl_bus.start;
  assign entry_o = ctrl_bus.entry;
  assign cont_o = ctrl_bus.cont;
  assign step_o = ctrl_bus.step;
  assign stop_o = ctrl_bus.stop;
  assign cause_clear_o = ctrl_bus.cause_clear;
  assign pstore_req_o = pstore_host_bus.req;
  assign pstore_we_o = pstore_host_bus.we;
  assign pstore_addr_o = pstore_host_bus.addr;
  assign pstore_wdata_o = pstore_host_bus.wdata;
  assign rf_reg_idx_o = rf_host_bus.reg_idx;
  assign rf_half_o = rf_host_bus.half;
  assign rf_we_o = rf_host_bus.we;
  assign rf_byte_en_o = rf_host_bus.byte_en;
  assign rf_wdata_o = rf_host_bus.wdata;
  assign overrun_clear_o = key_bus.overrun_clear;
  assign key_discard_o = key_bus.discard;
  assign key_take_o = key_bus.take;

endmodule

// csr_write is the slave's own name for an accepted CSR write (commands and IRQ_EN); RUNNING
// and the discard are the slave's interface members.
bind pcalc_wb_slave pcalc_formal_wb_props u_formal_wb_props (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .wb_adr_i(wb_adr_i),
    .wb_sel_i(wb_sel_i),
    .wb_cyc_i(wb_cyc_i),
    .wb_stb_i(wb_stb_i),
    .wb_we_i(wb_we_i),
    .wb_dat_i(wb_dat_i),
    .wb_dat_o(wb_dat_o),
    .wb_ack_o(wb_ack_o),
    .wb_err_o(wb_err_o),
    .side_effect(pstore.req || rf.we || csr_write || ctrl.start || ctrl.step || ctrl.cont
        || ctrl.stop || (ctrl.cause_clear != '0) || key.overrun_clear),
    .running(ctrl.running),
    .key_discard(key.discard)
);
