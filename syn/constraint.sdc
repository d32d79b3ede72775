set clk_period 2500
set io_fraction 0.2

# neighbour flip-flops, fast corner
set neighbour_clock_to_q 30

create_clock -name core_clock -period $clk_period [get_ports clk]

# input delays start at the clock pin of one of this block's own flip-flops,
# because the neighbour that drives an input sits on the same clock tree and
# launches after the tree's insertion delay, not at the ideal edge
set reference_flop [lindex [get_cells -filter "ref_name =~ DFFH*"] 0]
set input_reference {}

# a hierarchical top without flip-flops keeps the ideal edge
if {$reference_flop ne ""} {
  set input_reference [list -reference_pin \
    [get_pins -of_objects $reference_flop -filter "lib_pin_name == CLK"]]
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * $io_fraction}] -clock core_clock \
  {*}$input_reference $data_inputs
set_input_delay -min $neighbour_clock_to_q -clock core_clock \
  {*}$input_reference $data_inputs

# outputs keep the ideal edge, which is stricter than the neighbour's
# delayed capture clock for the maximum delay
set_output_delay -max [expr {$clk_period * $io_fraction}] -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]
