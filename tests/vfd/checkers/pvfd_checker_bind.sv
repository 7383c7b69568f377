// Binds the vfd checkers into pundit_vfd (test builds only), on its flat output ports and
// the unit interface instances.
bind pundit_vfd pvfd_port_checker #(
    .GRIDS(GRIDS)
) u_port_checker (
    .clk_i  (clk_i),
    .rst_i  (rst_i),
    .grid_o (grid_o),
    .anode_o(anode_o),
    .fil_a_o(fil_a_o),
    .fil_b_o(fil_b_o),
    .irq_o  (irq_o)
);

bind pundit_vfd pvfd_scan_checker #(
    .GRIDS(GRIDS)
) u_scan_checker (
    .clk_i (clk_i),
    .rst_i (rst_i),
    .grid_o(grid_o),
    .cfg   (cfg_bus),
    .bank  (bank_bus),
    .front (front_bus),
    .scan  (scan_bus)
);
