# LOAD
# A unit is loaded by the flow in OpenROAD. The whole block is timed in OpenSTA alone,
# because its repeated modules are black boxes that only their timing models describe
# (models in OMP_MODEL_DIR). OMP_MODELS gives each repeated module's figures from its own
# run: name, cells, area, macros, then worst reg2reg setup slack and failing endpoints, then
# the same for hold. Either way the SDC is read as written, not the canonical copy, so its
# pre-placement reset rule holds.
array set model_cells {}
array set model_figures {}
if {[info exists ::env(OMP_MODELS)]} {
  foreach {name cells area macros setup setup_failing hold hold_failing} $::env(OMP_MODELS) {
    set model_cells($name) $cells
    set model_figures($name) [list $area $macros $setup $setup_failing $hold $hold_failing]
  }
}

if {[llength [info commands ord::get_db]] > 0} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 1_2_yosys.v 1_2_yosys.sdc
} else {
  define_corners {*}$::env(CORNERS)
  foreach corner $::env(CORNERS) {
    foreach lib_file $::env([string toupper $corner]_LIB_FILES) {
      read_liberty -corner $corner $lib_file
    }
    foreach name [array names model_cells] {
      read_liberty -corner $corner $::env(OMP_MODEL_DIR)/${name}_$corner.lib
    }
  }
  read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
  link_design $::env(DESIGN_NAME)
  read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc
}

# TIMING MODELS
# A repeated module leaves one model per corner for the block run.
if {[info exists ::env(OMP_WRITE_MODEL)]} {
  foreach corner $::env(CORNERS) {
    write_timing_model -scene $corner -library_name $::env(DESIGN_NAME)_$corner \
      $::env(OMP_MODEL_DIR)/$::env(DESIGN_NAME)_$corner.lib
  }
}

set report $::env(REPORTS_DIR)/omp_synth.rpt
set path_count [expr {[info exists ::env(OMP_PATHS)] ? $::env(OMP_PATHS) : 10}]

proc emit {text} {
  upvar #0 report report
  set out [open $report a]
  puts $out $text
  close $out
}

close [open $report w]

# CELLS
# Areas come from the slow corner's Liberty files, and macros are the memories among them.
# A modelled instance is counted apart, and its module's figures join in the block section.
set std_cells 0
array set model_count {}
set std_area 0.0
set macros 0
set macro_area 0.0
array set macro_count {}
array set cell_area {}
array set cell_memory {}
set leaves [sta::leaf_instance_iterator]
while {[$leaves has_next]} {
  set cell [[$leaves next] liberty_cell]
  set name [get_name $cell]
  if {![info exists cell_area($name)]} {
    set cell_area($name) [get_property $cell area]
    set cell_memory($name) [get_property $cell is_memory]
  }
  if {[info exists model_cells($name)]} {
    incr model_count($name)
  } elseif {$cell_memory($name)} {
    incr macros
    incr macro_count($name)
    set macro_area [expr {$macro_area + $cell_area($name)}]
  } else {
    incr std_cells
    set std_area [expr {$std_area + $cell_area($name)}]
  }
}
$leaves finish

emit "== cells"
emit "design: $::env(DESIGN_NAME)"
emit "standard cells: $std_cells"
emit [format "standard cell area: %.1f um2" $std_area]
foreach name [lsort [array names model_count]] {
  emit "  $name instances: $model_count($name)"
}
emit "macros: $macros"
foreach name [lsort [array names macro_count]] {
  emit "  $name: $macro_count($name)"
}
emit [format "macro area: %.1f um2" $macro_area]
emit [format "total area: %.1f um2" [expr {$std_area + $macro_area}]]

# The first detailed report prints the libraries' warnings, which belong in the log.
report_checks -path_delay min_max -scenes {WC BC} -format full -group_path_count 1

# PATH GROUPS
# Registers include the macros, whose pins carry setup and hold checks. Only data pins
# are endpoints: the reset pins' recovery and removal checks are off until placement.
set inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_ni"} {
    lappend inputs $port
  }
}
set reg_clock_pins [all_registers -clock_pins]
set reg_data_pins [all_registers -data_pins]
set groups [list \
  reg2reg $reg_clock_pins $reg_data_pins \
  in2reg $inputs $reg_data_pins \
  reg2out $reg_clock_pins [all_outputs] \
  in2out $inputs [all_outputs]]

# Each group is a path group of its own, so one search serves every report below. Filtered
# with -from and -to instead, a report of 32 slice models and 2,365 cells took OpenSTA over
# ten minutes.
set group_names {}
foreach {name from to} $groups {
  if {[llength $from] > 0 && [llength $to] > 0} {
    group_path -name $name -from $from -to $to
    lappend group_names $name
  }
}

# Worst slack of a group and its count of failing endpoints, or nothing without a path.
proc group_slack {delay scene name} {
  upvar #0 group_names group_names
  if {[lsearch -exact $group_names $name] < 0} {
    return {}
  }
  set ends [find_timing_paths -path_delay $delay -scenes $scene -path_group $name \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $ends] == 0} {
    return {}
  }
  set worst [get_property [lindex $ends 0] slack]
  set failing [find_timing_paths -path_delay $delay -scenes $scene -path_group $name \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max -0.001]
  return [list $worst [llength $failing]]
}

proc slack_text {slack} {
  if {[llength $slack] == 0} {
    return none
  }
  return [format "%.1f ps, %d failing endpoints" {*}$slack]
}

array set group_result {}

proc emit_groups {delay scene} {
  upvar #0 groups groups group_result group_result
  foreach {name from to} $groups {
    set group_result($delay,$name) [group_slack $delay $scene $name]
    emit "$name: [slack_text $group_result($delay,$name)]"
  }
}

proc emit_paths {delay scene count} {
  upvar #0 group_names group_names report report
  foreach name $group_names {
    emit "-- $name"
    report_checks -path_delay $delay -scenes $scene -path_group $name -format summary \
      -group_path_count $count -endpoint_path_count 1 -unique_paths_to_endpoint >> $report
  }
}

# SETUP AT THE SLOW CORNER
emit "== setup WC"
emit_groups max WC
emit [format "total negative slack: %.1f ps" [sta::total_negative_slack -max -scene WC]]

emit "== worst setup paths WC"
emit_paths max WC $path_count

emit "== worst setup path detail WC"
report_checks -path_delay max -scenes WC -format full -group_path_count 2 -digits 1 >> $report

# HOLD AT THE FAST CORNER
# Clocks are ideal before clock tree synthesis, so this is an early look only.
emit "== hold BC"
emit_groups min BC

emit "== worst hold paths BC"
emit_paths min BC 5

# WHOLE BLOCK
# The block holds the shell's own cells and every instance of each repeated module, taken
# at that module's own figures. Paths inside a repeated module are timed only in its own
# run, so the block's reg2reg slack is the worst of this run and those runs. Its in2reg and
# reg2out paths are timed here, through the models.
if {[array size model_figures] > 0} {
  set block_cells $std_cells
  set block_area $std_area
  set block_macros $macros
  emit "== block cells"
  emit [format "shell: %d cells, %.1f um2, %d macros" $std_cells $std_area $macros]
  foreach name [lsort [array names model_figures]] {
    lassign $model_figures($name) area module_macros
    set count [expr {[info exists model_count($name)] ? $model_count($name) : 0}]
    set instances($name) $count
    emit [format "%s: %d instances of %d cells, %.1f um2 and %d macros each" \
      $name $count $model_cells($name) $area $module_macros]
    incr block_cells [expr {$count * $model_cells($name)}]
    set block_area [expr {$block_area + $count * $area}]
    incr block_macros [expr {$count * $module_macros}]
  }
  emit "standard cells: $block_cells"
  emit [format "standard cell area: %.1f um2" $block_area]
  emit "macros: $block_macros"
  emit [format "macro area: %.1f um2" $macro_area]
  emit [format "total area: %.1f um2" [expr {$block_area + $macro_area}]]

  foreach {delay scene title field} {max WC setup 2 min BC hold 4} {
    emit "== block $title $scene"
    foreach {name from to} $groups {
      set slack $group_result($delay,$name)
      set source "block run"
      if {$name eq "reg2reg"} {
        foreach module [lsort [array names model_figures]] {
          lassign [lrange $model_figures($module) $field end] worst failing
          if {![string is double -strict $worst]} {
            continue
          }
          set failing [expr {$failing * $instances($module)}]
          if {[llength $slack] == 0} {
            set slack [list $worst $failing]
            set source "$module own run"
          } else {
            if {$worst < [lindex $slack 0]} {
              set source "$module own run"
            }
            set slack [list [expr {min($worst, [lindex $slack 0])}] \
              [expr {[lindex $slack 1] + $failing}]]
          }
        }
      }
      if {[llength $slack] == 0} {
        emit "$name: none"
      } else {
        emit "$name: [slack_text $slack] (worst from $source)"
      }
    }
  }

  # The worst paths of this run, then those inside each repeated module from its own report.
  emit "== block worst setup paths WC"
  emit_paths max WC 3
  foreach {name module_report} $::env(OMP_MODEL_REPORTS) {
    emit "-- $name own run, reg2reg"
    set section ""
    set group ""
    set lines 0
    set source [open $module_report]
    while {[gets $source line] >= 0 && $lines < 7} {
      if {[string match "== *" $line]} {
        set section $line
      } elseif {[string match "-- *" $line]} {
        set group $line
      } elseif {$section eq "== worst setup paths WC" && $group eq "-- reg2reg"
                && [string trim $line] ne ""} {
        emit $line
        incr lines
      }
    }
    close $source
  }
}

emit "== reset"
emit "Recovery and removal checks are off before placement: the synchronized reset is one"
emit "unbuffered net to every flop, so no reset path is reported."
emit "== end"
