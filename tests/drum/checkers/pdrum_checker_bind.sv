// Binds the drum checkers and the cover points into pundit_drum (test builds only), on its
// flat ports and the unit interface instances.
bind pundit_drum pdrum_port_checker #(
    .COLUMNS(COLUMNS)
) u_port_checker (
    .clk_i   (clk_i),
    .rst_i   (rst_i),
    .wb_cyc_i(wb_cyc_i),
    .wb_stb_i(wb_stb_i),
    .wb_ack_o(wb_ack_o),
    .wb_err_o(wb_err_o),
    .hammer_o(hammer_o),
    .color_o (color_o),
    .feed_o  (feed_o),
    .motor_o (motor_o),
    .irq_o   (irq_o),
    .cfg     (cfg_bus),
    .seq     (seq_bus),
    .track   (track_bus)
);

bind pundit_drum pdrum_unit_checker u_unit_checker (
    .clk_i    (clk_i),
    .rst_i    (rst_i),
    .cfg      (cfg_bus),
    .tp_sensor(tp_bus),
    .rp_sensor(rp_bus),
    .track    (track_bus),
    .seq      (seq_bus),
    .bank     (bank_bus),
    .line     (line_bus)
);

bind pundit_drum pdrum_cover_points #(
    .COLUMNS(COLUMNS)
) u_cover_points (
    .clk_i    (clk_i),
    .rst_i    (rst_i),
    .hammer_o (hammer_o),
    .irq_o    (irq_o),
    .host     (reg_bus),
    .cfg      (cfg_bus),
    .bank     (bank_bus),
    .line     (line_bus),
    .tp_sensor(tp_bus),
    .rp_sensor(rp_bus),
    .track    (track_bus),
    .seq      (seq_bus)
);
