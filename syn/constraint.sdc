# =============================================================================
# constraint.sdc : clock and port timing, times in ps
# =============================================================================

set clk_period       2500

# Port budget. Every port of the block meets a register in the neighbouring
# logic, with 30% of the period left for that side's clock-to-output or setup
# and the wire to it. The minimum values assume an abutting register and no
# wire: 30 ps is the fast-corner clock-to-output of a flop, and -15 ps allows
# for the receiving flop's hold time.
set input_delay_max   750
set input_delay_min    30
set output_delay_max  750
set output_delay_min  -15

# Port drive and load
set driving_cell     BUFx2_ASAP7_75t_R
set output_load      4

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
current_design $::env(DESIGN_NAME)

if {[llength [get_ports -quiet i_clk]] != 1} {
  error "constraint.sdc: $::env(DESIGN_NAME) has no i_clk port"
}

create_clock -name i_clk -period $clk_period [get_ports i_clk]

# The neighbouring registers hang on the same balanced clock tree as the
# block's own, so the port delays are referenced to the clock pin of one
# register of the block. Once the tree is built, both sides of a port path then
# see the same insertion delay. Referenced to the ideal edge instead, every
# input to a flop fails hold by the whole insertion delay.
set port_reference [lindex [all_registers -clock_pins] 0]

# The same rule holds for a submodule laid out on its own, whose neighbours
# are the other modules of its unit. Every port but the clock gets both
# delays, so a design without a register to refer to is stopped here rather
# than left with its ports untimed.
if {$port_reference eq ""} {
  error "constraint.sdc: $::env(DESIGN_NAME) has no register for the port delay reference"
}

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock i_clk -max $input_delay_max -reference_pin $port_reference $data_inputs
set_input_delay -clock i_clk -min $input_delay_min -reference_pin $port_reference $data_inputs
set_driving_cell -lib_cell $driving_cell -pin Y $data_inputs

# -----------------------------------------------------------------------------
# Outputs
# -----------------------------------------------------------------------------
set_output_delay -clock i_clk -max $output_delay_max -reference_pin $port_reference [all_outputs]
set_output_delay -clock i_clk -min $output_delay_min -reference_pin $port_reference [all_outputs]
set_load $output_load [all_outputs]
