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

# port drive and load
# Every input is driven by the smallest buffer that the layout may use, whose
# own input switches in 40 ps. Every output drives 50 um of signal wire
# (0.173 fF/um in the platform's RC settings) and two flop inputs of 0.5 fF.
# The wire is also the estimate of each net of the top between two units.
set port_driver BUFx2_ASAP7_75t_R
set port_driver_slew 40
set port_wire [expr {50 * 0.173}]
set port_load [expr {$port_wire + 2 * 0.5}]
set clock_slew 20

set_driving_cell -lib_cell $port_driver -pin Y \
  -input_transition_rise $port_driver_slew -input_transition_fall $port_driver_slew $inputs
set_input_transition $clock_slew [get_ports clk]
set_load -pin_load $port_load $outputs
