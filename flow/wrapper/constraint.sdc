# Timing of herd_tam_wrapper: one 50 MHz clock, the wrapper's clock and the
# tile's test clock alike (WRCK is clk; every WSC and WPC signal is an enable).
set clk_period 20.0
# Each port gets 20% of the period outside the block: the driving flop's
# clock-to-output and the wire to the engine, the tile or the next wrapper.
# The block keeps 60% of the cycle for a path from a port to a port.
set io_budget [expr {0.2 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

# rst_n is timed as a data input: the wrapper's reset synchroniser releases
# its reset, so the pin's own arrival only has to meet the synchroniser's
# recovery and removal checks.
set_input_delay -max $io_budget -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_budget -clock clk [all_outputs]
# Hold is checked with no external delay: the nearest driver of an input may
# be a flop of the same clock beside the port, and the block takes no credit
# for its clock-to-output or its wire. A receiver's hold time is its own.
set_input_delay -min 0.0 -clock clk [all_inputs -no_clocks]
set_output_delay -min 0.0 -clock clk [all_outputs]
