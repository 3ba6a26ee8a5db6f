current_design $::env(DESIGN_NAME)

# CLOCK
# ASAP7 libraries are in picoseconds. 400 MHz.
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]

# PORT DELAYS
# The APB and AXI ports face the SoC interconnect, which launches and captures in flops on
# the same clock. Each side gets 40 % of the period for its clock-to-output and wiring, so
# inputs arrive by 1,000 ps and outputs are required 1,000 ps before the edge. The earliest
# input is a bare clock-to-output at the fast corner (20 ps). Outputs must hold 20 ps past
# the edge, the receiving flop's hold time with no credit for wire.
set in_max 1000
set in_min 20
set out_max 1000
set out_min -20

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $in_max -clock clk $data_inputs
set_input_delay -min $in_min -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# RESET
# rst_ni asserts asynchronously and is released through omp_rst_sync, so the port has no
# timed path.
set_false_path -from [get_ports rst_ni]

# Before placement the synchronized reset is one unbuffered net to every flop, so recovery
# and removal are checked only once the cells are placed and the net is buffered.
set omp_placed 0
if {![catch {ord::get_db_block} omp_block] && $omp_block ne "NULL"} {
  foreach omp_inst [$omp_block getInsts] {
    set omp_placed [$omp_inst isPlaced]
    break
  }
}
if {!$omp_placed} {
  set ::sta_recovery_removal_checks_enabled 0
}
