# Constraints of one unit laid out alone (times in picoseconds).
set clock_period 2500

# A neighbouring unit takes 500 ps of the cycle on its side of a port. The two
# budgets of one boundary add up to more than the cycle, so setup across units
# is timed end to end only by the whole design's synthesis.
set input_max 500
set input_min 50
set output_max 500
set output_min [expr {-$input_min}]
set uncertainty 50

create_clock -name clk -period $clock_period [get_ports clk]

# Ports are timed against a virtual clock that the layout aligns with the
# unit's own tree, because the neighbouring units sit on the same tree. Against
# the ideal clock, the tree's latency turned every input into a hold miss.
create_clock -name clk_ports -period $clock_period

# The ASAP7 platform and its Liberty files give no OCV derate and no hold
# margin, so setup and hold both take the whole design's 50 ps uncertainty and
# the layout's repair adds the hold buffers that this asks for.
set_clock_uncertainty $uncertainty [get_clocks {clk clk_ports}]

# Every port but the clock, the reset included, because the layout buffers it.
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk_ports $inputs
set_input_delay -min $input_min -clock clk_ports $inputs

# A neighbouring unit times its inputs as changing no earlier than 50 ps after
# the edge, so every output must hold that long (the negative minimum).
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]
