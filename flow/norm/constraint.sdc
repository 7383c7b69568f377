# pundit_norm timing constraints for ASAP7 (time unit ps): one 400 MHz clock on clk_i and
# delays on every other port, reset included.
current_design pundit_norm

set clk_period 2500
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Every port faces a registered partner in the same clock domain: the producer of the
# operand stream and the consumer of the results. A fifth of the period (500 ps) is left
# outside the block on each side for that partner's clock to output or setup and the
# wiring. Inside, the in_* fields reach only rank 1 and the skid entry, and out_ready_i
# runs the ready chain to every rank's enable and the in_ready_o flop.
set io_delay [expr {$clk_period * 0.2}]

set_input_delay $io_delay -clock clk_i [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk_i [all_outputs]
