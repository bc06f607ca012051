# Scheduler constraints, one 400 MHz clock
# ASAP7 cell libraries work in ps and fF, so every time here is in ps.

current_design cpt_mcs_top

set clk_period 2500
set clk_port [get_ports clk_i]

create_clock -name clk_i -period $clk_period $clk_port

# Port budget
# The logic outside the block gets 40% of the period on either side (max), and
# at least 100 ps of clock-to-q and wire there (min). The host, DFI and APB
# ports of the scheduler are all registered on the inside or feed registers
# through a few gates, so 1500 ps is left for each port path.
set io_max [expr {0.40 * $clk_period}]
set io_min 100

set inputs [all_inputs -no_clocks]
set reset_ports [get_ports rst_ni]

set_input_delay -max $io_max -clock clk_i $inputs
set_input_delay -min $io_min -clock clk_i $inputs
set_output_delay -max $io_max -clock clk_i [all_outputs]
set_output_delay -min $io_min -clock clk_i [all_outputs]

# Port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]

# rst_ni is asynchronous to clk_i and only clears the two-flop reset
# synchronizer, so it has no timed relation to the clock. Its port delays
# above only keep every port constrained.
set_false_path -from $reset_ports
