# ----------------------------------------------------------------------------
# hf_bisr.sdc : clock and port constraints at 425 MHz
# ----------------------------------------------------------------------------

# Times are in ps and loads in fF, the units of the ASAP7 standard cells.
# The same constraints serve the whole block and each unit laid out alone.

# ============================================================================
# Clock
# ============================================================================

set clock_period      2353

# Skew and jitter that the ideal clock of synthesis leaves out
set clock_uncertainty 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup $clock_uncertainty [get_clocks clk]

# ============================================================================
# Port budget
# ============================================================================

# The budget gives the share of the period that the logic on the far side of
# a port takes, before an input and after an output. The AXI and APB masters,
# the straps and the reset come from registers outside the block, so they get
# a quarter. A port between two units is split at half the period, and both
# units use that half, so a path from a register of one unit to a register of
# the other fits in one period when both units meet it. A path that passes
# through a unit from input to output has no time left under this split and
# must be registered in one of the units.
set block_port_share  0.25
set unit_port_share   0.50

# Logic beyond a port changes its value no earlier than this after the clock
# edge (a register's clock-to-output time), and needs the value held as long.
set port_hold_delay   40

set port_load         4.0

# ============================================================================
# Port delays
# ============================================================================

set data_inputs   [all_inputs -no_clocks]
set data_outputs  [all_outputs]
set block_inputs  [get_ports -quiet {axi_*_i apb_*_i boot_march_en_i init_hold_i rst_ni}]
set block_outputs [get_ports -quiet {axi_*_o apb_*_o irq_o}]

set unit_port_delay  [expr {round($unit_port_share * $clock_period)}]
set block_port_delay [expr {round($block_port_share * $clock_period)}]

set_input_delay  -clock clk -max $unit_port_delay  $data_inputs
set_output_delay -clock clk -max $unit_port_delay  $data_outputs
if {[llength $block_inputs] > 0} {
  set_input_delay  -clock clk -max $block_port_delay $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_output_delay -clock clk -max $block_port_delay $block_outputs
}

# A bank takes a host beat in the cycle it is offered, to keep the read
# latency at five cycles, and an initialization row in the cycle it is
# offered, so its host and init readies follow their valids through the
# arbitration. The AXI port and the boot March drive these valids from
# registers and take the readies into registers, so the far side gets a
# quarter of the period on each side and the bank the half between. The
# sending units use the same split from their side.
set through_port_share 0.25
set through_near_delay [expr {round($through_port_share * $clock_period)}]
set through_far_delay  [expr {round((1.0 - $through_port_share) * $clock_period)}]

set bank_through_inputs  [get_ports -quiet {host_rd_*_i host_wr_*_i init_valid_i init_req_i}]
set bank_through_outputs [get_ports -quiet {host_rd_ready_o host_wr_ready_o init_ready_o}]
set axi_through_outputs  [get_ports -quiet {host_rd_valid_o host_rd_o host_wr_valid_o host_wr_o}]
set axi_through_inputs   [get_ports -quiet {host_rd_ready_i host_wr_ready_i}]

# The boot March's port names are shared with the scrub, so they are picked
# by init_done_o, which only hf_tmarch drives.
set boot_through_outputs {}
set boot_through_inputs  {}
if {[llength [get_ports -quiet init_done_o]] > 0} {
  set boot_through_outputs [get_ports -quiet {mnt_valid_o mnt_req_o}]
  set boot_through_inputs  [get_ports -quiet {mnt_ready_i}]
}

if {[llength $bank_through_inputs] > 0} {
  set_input_delay -clock clk -max $through_near_delay $bank_through_inputs
}
if {[llength $bank_through_outputs] > 0} {
  set_output_delay -clock clk -max $through_near_delay $bank_through_outputs
}
if {[llength $axi_through_outputs] > 0} {
  set_output_delay -clock clk -max $through_far_delay $axi_through_outputs
}
if {[llength $axi_through_inputs] > 0} {
  set_input_delay -clock clk -max $through_far_delay $axi_through_inputs
}
if {[llength $boot_through_outputs] > 0} {
  set_output_delay -clock clk -max $through_far_delay $boot_through_outputs
}
if {[llength $boot_through_inputs] > 0} {
  set_input_delay -clock clk -max $through_far_delay $boot_through_inputs
}

set_input_delay  -clock clk -min $port_hold_delay $data_inputs
set_output_delay -clock clk -min [expr {-$port_hold_delay}] $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load $data_outputs

# ============================================================================
# Exceptions
# ============================================================================

# The reset net reaches every register and is buffered only in placement, so
# its recovery paths are left out until then. The layout stage sets
# RESET_PATHS_TIMED, after which rst_ni is timed with the budget above.
if {![info exists ::env(RESET_PATHS_TIMED)]} {
  set_false_path -from [get_ports rst_ni]
}
