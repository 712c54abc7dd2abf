# 480 MHz, in picoseconds as the ASAP7 libraries are
set period 2083
create_clock -name clk -period $period [get_ports clk]

# BOUNDARY
# Every port except the clock gets at most 30% of the period outside the block and at least
# nothing, so long paths are checked against 70% and hold against zero.
set boundary_max [expr {0.3 * $period}]
set boundary_min 0
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $boundary_max $inputs
set_input_delay -clock clk -min $boundary_min $inputs
set_output_delay -clock clk -max $boundary_max [all_outputs]
set_output_delay -clock clk -min $boundary_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

# RESET
# The reset is synchronous. Its paths to register data pins and macro inputs are left out, because
# before placement its net has no buffer tree, and the layout runs time them once the tree is built.
# It also reaches outputs (l2_ready, m_axi_arvalid) and the bank clock-gate enables through logic,
# and those paths stay timed here.
set_false_path -from [get_ports rst_n] -to [all_registers -edge_triggered -data_pins]
