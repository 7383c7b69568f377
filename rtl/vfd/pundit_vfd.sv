// pundit_vfd: top level of the vacuum-fluorescent grid and anode driver. Flat ports; every
// unit connected through the interface instances below. Every output comes from a flop
// inside a unit.
module pundit_vfd
  import pvfd_pkg::*;
#(
    parameter int GRIDS = GRIDS_DEFAULT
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
    output logic [  GRIDS-1:0] grid_o,
    output logic [ANODE_W-1:0] anode_o,
    output logic               fil_a_o,
    output logic               fil_b_o,
    output logic               irq_o
);

  // The parameter range is the specification's; anything outside fails elaboration.
  if (GRIDS < GRIDS_MIN || GRIDS > GRIDS_MAX) begin : g_grids_range
    $fatal(
        1, "GRIDS = %0d is outside the specification's range %0d..%0d", GRIDS, GRIDS_MIN, GRIDS_MAX
    );
  end

  pcom_reg_if reg_bus ();
  pvfd_cfg_if cfg_bus ();
  pvfd_bank_if bank_bus ();
  pvfd_front_if #(.GRIDS(GRIDS)) front_bus ();
  pvfd_scan_if scan_bus ();
  pvfd_fil_if fil_bus ();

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

  pvfd_regs #(
      .GRIDS(GRIDS)
  ) u_regs (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .reg_port(reg_bus),
      .cfg     (cfg_bus),
      .bank    (bank_bus),
      .fil     (fil_bus),
      .irq_o   (irq_o)
  );

  pvfd_dmem #(
      .GRIDS(GRIDS)
  ) u_dmem (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .bank (bank_bus),
      .front(front_bus)
  );

  pvfd_scan #(
      .GRIDS(GRIDS)
  ) u_scan (
      .clk_i (clk_i),
      .rst_i (rst_i),
      .cfg   (cfg_bus),
      .scan  (scan_bus),
      .grid_o(grid_o)
  );

  pvfd_decode #(
      .GRIDS(GRIDS)
  ) u_decode (
      .cfg  (cfg_bus),
      .front(front_bus),
      .scan (scan_bus)
  );

  pvfd_anode u_anode (
      .clk_i  (clk_i),
      .rst_i  (rst_i),
      .scan   (scan_bus),
      .anode_o(anode_o)
  );

  pvfd_fil u_fil (
      .clk_i  (clk_i),
      .rst_i  (rst_i),
      .fil    (fil_bus),
      .fil_a_o(fil_a_o),
      .fil_b_o(fil_b_o)
  );

endmodule
