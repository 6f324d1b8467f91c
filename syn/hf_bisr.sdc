# ----------------------------------------------------------------------------
# hf_bisr.sdc : clock and port constraints at 425 MHz
# ----------------------------------------------------------------------------

# Times are in ps and loads in fF, the units of the ASAP7 standard cells.

# ============================================================================
# Clock
# ============================================================================

set clock_period      2353

# Skew and jitter that the ideal clock of synthesis leaves out
set clock_uncertainty 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup $clock_uncertainty [get_clocks clk]

# ============================================================================
# Port budgets
# ============================================================================

# The AXI and APB masters sit on the same clock and get a quarter of the
# period outside the block on each side.
set input_delay_max   [expr {round(0.25 * $clock_period)}]
set input_delay_min   40
set output_delay_max  [expr {round(0.25 * $clock_period)}]
set output_delay_min  0
set port_load         4.0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $input_delay_max  $data_inputs
set_input_delay  -clock clk -min $input_delay_min  $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load [all_outputs]

# ============================================================================
# Exceptions
# ============================================================================

# The reset net reaches every register and is buffered only in placement, so
# its recovery paths are left out until then. The layout stage sets
# RESET_PATHS_TIMED, after which rst_ni is timed with the budget above.
if {![info exists ::env(RESET_PATHS_TIMED)]} {
  set_false_path -from [get_ports rst_ni]
}
