# Constraints of one unit laid out alone (times in picoseconds).
set clock_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 50

set setup_uncertainty 50
set hold_uncertainty 10

create_clock -name clk -period $clock_period [get_ports clk]

# Ports are timed against a virtual clock that the layout aligns with the
# unit's own tree, because the neighbouring units sit on the same tree. Against
# the ideal clock, the tree's latency turned every input into a hold miss.
create_clock -name clk_ports -period $clock_period

# A register that holds its own value through an enable has about 50 ps from
# clock to input at the fast corner, so the setup uncertainty would put a hold
# buffer on nearly every one of them.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk clk_ports}]

# Every port but the clock, the reset included, because the layout buffers it.
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk_ports $inputs
set_input_delay -min $input_min -clock clk_ports $inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]
