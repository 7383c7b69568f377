# pundit_vfd timing constraints for ASAP7 (time unit ps): one 400 MHz clock on clk_i and
# delays on every other port, reset included.
current_design pundit_vfd

set clk_period 2500
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Every port faces a registered partner in the same clock domain: the Wishbone master's
# flops and the board's high-voltage drivers and filament bridge. A fifth of the period
# (500 ps) is left outside the block on each side for that partner's clock to output or
# setup and the board wiring; inside, the Wishbone inputs keep the other 2000 ps for the
# address decode, the refusal rules and the read mux, which act in the accepting clock.

# Latest arrival (-max): the fifth of the period above. Earliest arrival (-min): an input
# may change right after the edge, as a partner's flop in the same clock has no clock to
# output that STA may count on, so 0 ps; an output must hold past the receiving flop's hold
# window, taken as 30 ps (the platform's DFFHQNx1 at the fast corner needs up to about
# 30 ps at the slews used here), so -30 ps. Hold repair then pads any short input path.
set io_delay_max [expr {$clk_period * 0.2}]
set input_delay_min 0
set output_delay_min -30
set_input_delay -max $io_delay_max -clock clk_i [all_inputs -no_clocks]
set_input_delay -min $input_delay_min -clock clk_i [all_inputs -no_clocks]
set_output_delay -max $io_delay_max -clock clk_i [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i [all_outputs]
