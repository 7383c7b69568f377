# pundit_calc timing constraints for ASAP7 (time unit ps): one 400 MHz clock on clk_i and
# delays on every other port, reset and the asynchronous keypad columns included.
current_design pundit_calc

set clk_period 2500
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Every port faces a registered partner in the same clock domain: the Wishbone master's
# flops, the adapter board's latches and the keypad matrix through the synchronizer. A
# fifth of the period (500 ps) is left outside the block on each side for that partner's
# clock to output or setup and the board wiring; inside, the Wishbone inputs still need
# the other 2000 ps, as the slave's strobes reach the sequencer's next-PC select, the
# program store's address and the register file's write enables in the accepting clock.
set io_delay [expr {$clk_period * 0.2}]

# kp_col_i is asynchronous, but its only load is the first synchronizer flop, so it is
# timed like the other inputs rather than excepted.
set_input_delay $io_delay -clock clk_i [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk_i [all_outputs]
