// Binds the key-take checker into pundit_calc (test builds only), on its keypad ports and the
// control, issue and key interface instances.
bind pundit_calc pcalc_key_take_checker u_key_take_checker (
    .clk_i      (clk_i),
    .rst_i      (rst_i),
    .running    (ctrl_bus.running),
    .start      (ctrl_bus.start),
    .key_discard(key_bus.discard),
    .issue      (issue_bus.issue),
    .op         (issue_bus.op),
    .key_valid_o(key_valid_o),
    .key_code_o (key_code_o),
    .key_avail  (key_bus.avail),
    .key_code   (key_bus.code),
    .key_take   (key_bus.take)
);
