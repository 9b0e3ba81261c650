# Timing of herd_tam_misr: one 50 MHz clock for the MISR, the TAM source and
# the wrappers; the WPC strobes and WPO responses it taps are enables and
# data sampled on the same clock.
set clk_period 20.0
# Each port gets 20% of the period outside the block: the driving flop's
# clock-to-output and the wire from the host, the wrappers' WPC inputs or
# their WPO flops (or the integrator's return-path flops). No path runs from
# a port to a port through logic alone.
set io_budget [expr {0.2 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

# rst_n is timed as a data input: the reset synchroniser releases its reset,
# so the pin's own arrival only has to meet the synchroniser's recovery and
# removal checks.
set_input_delay -max $io_budget -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_budget -clock clk [all_outputs]
# Hold is checked with no external delay: the nearest driver of an input may
# be a flop of the same clock beside the port, and the block takes no credit
# for its clock-to-output or its wire. A receiver's hold time is its own.
set_input_delay -min 0.0 -clock clk [all_inputs -no_clocks]
set_output_delay -min 0.0 -clock clk [all_outputs]
