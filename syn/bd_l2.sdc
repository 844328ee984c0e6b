set clock_period 2604

create_clock -name clk -period $clock_period [get_ports clk]

# The cores, the fabric and the APB master sit on the same balanced clock
# tree, so port delays count from the clock edge at the registers. They go on
# a virtual clock, which the layout gives the latency of the tree.
create_clock -name clk_ports -period $clock_period

# port budgets
# Every neighbour registers its side of the port, so 30% of the cycle
# (781 ps) outside the block is a safe maximum. A minimum of 0 ps keeps hold
# safe against a neighbour register with no logic and no clock-to-output delay.
set port_max [expr {round(0.3 * $clock_period)}]
set port_min 0

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -clock clk_ports -max $port_max $inputs
set_input_delay -clock clk_ports -min $port_min $inputs
set_output_delay -clock clk_ports -max $port_max $outputs
set_output_delay -clock clk_ports -min $port_min $outputs
