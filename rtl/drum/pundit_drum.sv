// pundit_drum: top level of the print-drum timing sequencer. Flat ports; every unit connected
// through the interface instances below. Every output comes from a flop inside a unit.
module pundit_drum
  import pdrum_pkg::*;
#(
    parameter int COLUMNS = COLUMNS_DEFAULT
) (
    input  logic               clk_i,
    input  logic               rst_i,
    input  logic [       11:2] wb_adr_i,
    input  logic [        3:0] wb_sel_i,
    input  logic               wb_cyc_i,
    input  logic               wb_stb_i,
    input  logic               wb_we_i,
    input  logic [ HOST_W-1:0] wb_dat_i,
    output logic [ HOST_W-1:0] wb_dat_o,
    output logic               wb_ack_o,
    output logic               wb_err_o,
    input  logic               tp_i,
    input  logic               rp_i,
    output logic [COLUMNS-1:0] hammer_o,
    output logic               color_o,
    output logic               feed_o,
    output logic               motor_o,
    output logic               irq_o
);

  // The parameter range is the specification's; anything outside fails elaboration.
  if (COLUMNS < COLUMNS_MIN || COLUMNS > COLUMNS_MAX) begin : g_columns_range
    $fatal(
        1,
        "COLUMNS = %0d is outside the specification's range %0d..%0d",
        COLUMNS,
        COLUMNS_MIN,
        COLUMNS_MAX
    );
  end

  pcom_reg_if reg_bus ();
  pdrum_cfg_if cfg_bus ();
  pdrum_bank_if bank_bus ();
  pdrum_line_if #(.COLUMNS(COLUMNS)) line_bus ();
  pdrum_sensor_if tp_bus ();
  pdrum_sensor_if rp_bus ();
  pdrum_track_if track_bus ();
  pdrum_seq_if seq_bus ();

  pcom_wb_front u_wb_front (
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
      .reg_port(reg_bus)
  );

  pdrum_regs #(
      .COLUMNS(COLUMNS)
  ) u_regs (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .reg_port(reg_bus),
      .cfg     (cfg_bus),
      .bank    (bank_bus),
      .tp      (tp_bus),
      .rp      (rp_bus),
      .track   (track_bus),
      .seq     (seq_bus),
      .irq_o   (irq_o)
  );

  pdrum_lbuf #(
      .COLUMNS(COLUMNS)
  ) u_lbuf (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .bank (bank_bus),
      .line (line_bus),
      .cfg  (cfg_bus)
  );

  pdrum_sensor u_tp_sensor (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .sensor_i(tp_i),
      .sensor  (tp_bus)
  );

  pdrum_sensor u_rp_sensor (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .sensor_i(rp_i),
      .sensor  (rp_bus)
  );

  pdrum_track u_track (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .tp   (tp_bus),
      .rp   (rp_bus),
      .cfg  (cfg_bus),
      .track(track_bus)
  );

  pdrum_sched #(
      .COLUMNS(COLUMNS)
  ) u_sched (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .track   (track_bus),
      .seq     (seq_bus),
      .line    (line_bus),
      .cfg     (cfg_bus),
      .hammer_o(hammer_o)
  );

  pdrum_seq u_seq (
      .clk_i  (clk_i),
      .rst_i  (rst_i),
      .seq    (seq_bus),
      .track  (track_bus),
      .line   (line_bus),
      .cfg    (cfg_bus),
      .motor_o(motor_o),
      .color_o(color_o),
      .feed_o (feed_o)
  );

endmodule
