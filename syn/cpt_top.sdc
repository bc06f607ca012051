# Catalpa-PTS constraints, one 400 MHz clock
# ASAP7 cell libraries work in ps and fF, so every time here is in ps.

current_design cpt_top

set clk_period 2500
set clk_port [get_ports clk_i]

create_clock -name clk_i -period $clk_period $clk_port

# Port budget
# We give the logic outside the block 40% of the period on either side (max)
# and assume at least 100 ps of clock-to-q and wire there (min). A register to
# port path then has 1500 ps, and the controller's command phases crossing the
# ownership mux (dfi_mc_cmd_i to dfi_phy_cmd_o) have the 500 ps between the two
# budgets, which is timed as an ordinary path.
set io_max [expr {0.40 * $clk_period}]
set io_min 100

set inputs [all_inputs -no_clocks]
set reset_ports [get_ports {rst_ni phy_rst_ni}]

set_input_delay -max $io_max -clock clk_i $inputs
set_input_delay -min $io_min -clock clk_i $inputs
set_output_delay -max $io_max -clock clk_i [all_outputs]
set_output_delay -min $io_min -clock clk_i [all_outputs]

# Port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]

# Both reset inputs are asynchronous to clk_i and are synchronized inside.
# phy_rst_ni only clears the reset synchronizer and rst_ni only feeds the data
# pin of a two-flop synchronizer, so neither has a timed relation to the clock.
# Their port delays above only keep every port constrained.
set_false_path -from $reset_ports
