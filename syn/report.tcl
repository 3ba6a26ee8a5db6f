source $::env(SCRIPTS_DIR)/load.tcl

# The SDC is read as written, not the canonical copy, so its pre-placement reset rule holds.
load_design 1_2_yosys.v 1_2_yosys.sdc

set report $::env(REPORTS_DIR)/omp_synth.rpt
set path_count [expr {[info exists ::env(OMP_PATHS)] ? $::env(OMP_PATHS) : 30}]

proc emit {text} {
  upvar #0 report report
  set out [open $report a]
  puts $out $text
  close $out
}

close [open $report w]

# CELLS
set std_cells 0
set macros 0
array set macro_count {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
    incr macro_count([$master getName])
  } else {
    incr std_cells
  }
}

emit "== cells"
emit "design: $::env(DESIGN_NAME)"
emit "standard cells: $std_cells"
emit "macros: $macros"
foreach name [lsort [array names macro_count]] {
  emit "  $name: $macro_count($name)"
}

# SETUP AT THE SLOW CORNER
set wns [sta::worst_slack -max -scene WC]
set tns [sta::total_negative_slack -max -scene WC]

emit "== setup WC"
emit [format "worst setup slack: %.1f ps" $wns]
emit [format "total negative slack: %.1f ps" $tns]
emit "== worst setup paths WC"
report_checks -path_delay max -scenes WC -format summary -group_path_count $path_count \
  -endpoint_path_count 1 -unique_paths_to_endpoint >> $report
emit "== worst register paths WC"
report_checks -path_delay max -scenes WC -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -format summary -group_path_count 10 -endpoint_path_count 1 \
  -unique_paths_to_endpoint >> $report
emit "== worst setup path detail WC"
report_checks -path_delay max -scenes WC -format full -group_path_count 3 -digits 1 >> $report

# HOLD AT THE FAST CORNER
# Clocks are ideal before clock tree synthesis, so this is an early look only.
set whs [sta::worst_slack -min -scene BC]

emit "== hold BC"
emit [format "worst hold slack: %.1f ps" $whs]
emit "== end"
