// pcalc_formal_pstore_top: formal harness of the program store (pcalc_pstore with the RAM
// wrapper's behavioural model), pcalc_wb_slave and pcalc_useq wired as in pundit_calc. The bus,
// the execute unit's checks and flags, the key register and the register-file read data are
// free inputs; the sequencer fetches its instructions from the store.
module pcalc_formal_pstore_top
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
    output logic                 running_o,
    output logic [REG_IDX_W-1:0] rf_reg_idx_o,
    output logic                 rf_half_o,
    output logic                 rf_we_o,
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

  pcalc_pstore u_pstore (
      .clk_i(clk_i),
      .fetch(fetch_bus),
      .host (pstore_host_bus)
  );

  pcalc_useq u_useq (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .ctrl (ctrl_bus),
      .fetch(fetch_bus),
      .issue(issue_bus),
      .key  (key_bus)
  );

  // ram_en, ram_we, ram_addr and ram_rdata are the store's own names for its RAM port (fixed
  // for bound checkers); the RAM's write data is the host port's.
  pcalc_formal_pstore_props u_props (
      .clk_i      (clk_i),
      .rst_i      (rst_i),
      .wb_adr_i   (wb_adr_i),
      .wb_sel_i   (wb_sel_i),
      .wb_cyc_i   (wb_cyc_i),
      .wb_stb_i   (wb_stb_i),
      .wb_we_i    (wb_we_i),
      .wb_dat_i   (wb_dat_i),
      .wb_dat_o   (wb_dat_o),
      .wb_ack_o   (wb_ack_o),
      .wb_err_o   (wb_err_o),
      .running    (ctrl_bus.running),
      .fetch_en   (fetch_bus.en),
      .fetch_addr (fetch_bus.addr),
      .fetch_instr(fetch_bus.instr),
      .host_req   (pstore_host_bus.req),
      .ram_en     (u_pstore.ram_en),
      .ram_we     (u_pstore.ram_we),
      .ram_addr   (u_pstore.ram_addr),
      .ram_wdata  (pstore_host_bus.wdata),
      .ram_rdata  (u_pstore.ram_rdata)
  );

  assign running_o = ctrl_bus.running;
  assign rf_reg_idx_o = rf_host_bus.reg_idx;
  assign rf_half_o = rf_host_bus.half;
  assign rf_we_o = rf_host_bus.we;
  assign rf_byte_en_o = rf_host_bus.byte_en;
  assign rf_wdata_o = rf_host_bus.wdata;
  assign imm_o = issue_bus.imm;
  assign dc_o = issue_bus.dc;
  assign overrun_clear_o = key_bus.overrun_clear;
  assign key_discard_o = key_bus.discard;
  assign key_take_o = key_bus.take;

endmodule
