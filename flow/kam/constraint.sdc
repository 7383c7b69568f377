# pundit_kam timing constraints for ASAP7 (time unit ps): one 400 MHz clock on clk_i and
# delays on every other port, both resets and the asynchronous power-fail warning included.
current_design pundit_kam

set clk_period 2500
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Every port faces a registered partner in the same clock domain: the Wishbone master's
# flops and the supervisors' outputs. A fifth of the period (500 ps) is left outside the
# block on each side for that partner's clock to output or setup and the board wiring;
# inside, the Wishbone inputs keep the other 2000 ps, as a memory-window address reaches
# the storage read, the decoder, the refusal, the read data and the write-back in the
# accepting clock.
set io_delay [expr {$clk_period * 0.2}]

# pwr_fail_i is asynchronous, but its only load is the first synchronizer flop, so it is
# timed like the other inputs rather than excepted.
set_input_delay $io_delay -clock clk_i [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk_i [all_outputs]
