# Timing of herd_tam_tap: one 50 MHz clock. TCK is not a clock here: it is
# oversampled on clk, like TMS, TDI and TRST_N, through the synchroniser.
set clk_period 20.0
# Each port gets 20% of the period outside the block: the driving flop's
# clock-to-output and the wire from the engine, the pad register or the pad.
# The block keeps 60% of the cycle for a path from a port to a port.
set io_budget [expr {0.2 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

# The pins TCK, TMS, TDI and TRST_N are asynchronous to clk, but each goes
# straight to a synchroniser flop, so timing them as clk inputs costs nothing
# and keeps the four paths short and alike; no false path is needed. rst_n
# is timed as a data input: the reset synchroniser releases its reset, so the
# pin's own arrival only has to meet the synchroniser's recovery and removal
# checks.
set_input_delay -max $io_budget -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_budget -clock clk [all_outputs]
# Hold is checked with no external delay: the nearest driver of an input may
# be a flop of the same clock beside the port, and the block takes no credit
# for its clock-to-output or its wire. A receiver's hold time is its own.
set_input_delay -min 0.0 -clock clk [all_inputs -no_clocks]
set_output_delay -min 0.0 -clock clk [all_outputs]
