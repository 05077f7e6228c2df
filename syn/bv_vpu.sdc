# Timing constraints of the vector unit for ASAP7 (times in picoseconds).
set clock_period 2500

# The core and the L2 port take 500 ps of the cycle on their side of every
# port, and change their outputs no earlier than 50 ps after the edge. Our
# outputs must hold as long as theirs, hence the negative minimum.
set input_max 500
set input_min 50
set output_max 500
set output_min [expr {-$input_min}]

create_clock -name clk -period $clock_period [get_ports clk]

# The ASAP7 platform and its Liberty files give no OCV derate and no hold
# margin, so 50 ps covers the skew and variation of a tree not yet built.
set_clock_uncertainty 50 [get_clocks clk]

# Every port but the clock. The reset is synchronous and reaches the next-state
# logic of every unit's control registers, and several outputs, in one cycle.
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
