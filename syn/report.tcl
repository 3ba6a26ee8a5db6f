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
set failing_slack -0.001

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
  upvar #0 group_names group_names failing_slack failing_slack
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
    -group_path_count 100000 -endpoint_path_count 1 -slack_max $failing_slack]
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

# START POINTS
# The worst reg2reg path of each start point and its count of failing endpoints, so a
# failing broadcast shows once however many endpoints it drives. The slack on a register's
# output pins bounds every path from it, so registers are timed one at a time with -from,
# lowest bound first, until every register that can fail and the start_count worst are done.
# A macro or a repeated module's model is one start point, like a flop.
set start_count [expr {[info exists ::env(OMP_START_POINTS)] ? $::env(OMP_START_POINTS) : 20}]

# With 16,904 failing endpoints on the 32-lane shell a search took 0.2 to 0.7 s, so the
# search stops after this many registers and the report says so, which fails the target.
set start_searches [expr {[info exists ::env(OMP_START_SEARCHES)] ? $::env(OMP_START_SEARCHES) : 5000}]

# Pin slack and path slack differ in the last digits, so a bound is taken this loosely (ps).
# A start point within it of the last one listed counts as a tie and may be left out, which
# keeps hundreds of equal bank address registers from being timed one by one.
set bound_margin 0.05

# Rows of start point, end point, slack and failing endpoints, worst first: every failing
# start point, and others up to start_count.
proc start_points {delay scene name} {
  upvar #0 start_count count failing_slack failing_slack bound_margin margin \
    start_searches limit
  upvar 1 searched searched registers registers covered covered stopped stopped
  array set bound {}
  array set object {}
  foreach pin [all_registers -output_pins] {
    set slack [get_property $pin [expr {$delay eq "max" ? "slack_max" : "slack_min"}]]
    if {![string is double -strict $slack]} {
      continue
    }
    set instance [get_cells -of_objects $pin]
    set register [get_full_name $instance]
    if {![info exists bound($register)] || $slack < $bound($register)} {
      set bound($register) $slack
      set object($register) $instance
    }
  }
  set order {}
  foreach register [array names bound] {
    lappend order [list $register $bound($register)]
  }
  set registers [llength $order]

  # Every failing path ends on one of the group's failing endpoints, and -to them spares
  # each register's search a visit to every endpoint of the design.
  set ends {}
  foreach path [find_timing_paths -path_delay $delay -scenes $scene -path_group $name \
                  -group_path_count 1000000 -endpoint_path_count 1 -slack_max $failing_slack] {
    lappend ends [get_property $path endpoint]
  }

  set rows {}
  set searched 0
  set stopped 0
  array set failing_ends {}
  foreach entry [lsort -real -index 1 $order] {
    lassign $entry register lowest
    set may_fail [expr {[llength $ends] > 0 && $lowest - $margin <= $failing_slack}]
    set may_rank [expr {[llength $rows] < $count
                        || $lowest + $margin < [lindex $rows [expr {$count - 1}] 2]}]
    if {!$may_fail && !$may_rank} {
      break
    }
    if {$searched >= $limit} {
      set stopped 1
      break
    }
    incr searched
    set from $object($register)
    set paths {}
    if {$may_fail} {
      set paths [find_timing_paths -from $from -to $ends -path_delay $delay -scenes $scene \
        -path_group $name -group_path_count 1000000 -endpoint_path_count 1 -slack_max $failing_slack]
    }
    set failing [llength $paths]
    if {$failing == 0} {
      if {!$may_rank} {
        continue
      }
      set paths [find_timing_paths -from $from -path_delay $delay -scenes $scene \
        -path_group $name -group_path_count 1 -endpoint_path_count 1]
    }
    set worst {}
    foreach path $paths {
      set slack [get_property $path slack]
      if {$failing > 0} {
        set failing_ends([get_full_name [get_property $path endpoint]]) 1
      }
      if {$worst eq {} || $slack < [lindex $worst 2]} {
        set worst [list [get_full_name [get_property $path startpoint]] \
          [get_full_name [get_property $path endpoint]] $slack $failing]
      }
    }
    if {$worst ne {}} {
      set rows [lsort -real -index 2 [lappend rows $worst]]
    }
  }
  set covered [array size failing_ends]
  return [lrange $rows 0 [expr {max($count, [count_failing_rows $rows]) - 1}]]
}

proc slack_value {slack} {
  return [expr {$slack eq {} ? "none" : [format "%.1f" $slack]}]
}

proc start_row {row {note ""}} {
  lassign $row start end slack count_failing
  return [string trimright [format "%9.1f %8d  %s -> %s  %s" $slack $count_failing $start $end $note]]
}

proc count_failing_rows {rows} {
  set count 0
  foreach row $rows {
    if {[lindex $row 3] > 0} {
      incr count
    }
  }
  return $count
}

array set start_result {}
array set start_covered {}

proc emit_start_points {delay scene} {
  upvar #0 group_names group_names start_result start_result group_result group_result \
    start_covered start_covered
  if {[lsearch -exact $group_names reg2reg] < 0} {
    set start_result($delay) {}
    set start_covered($delay) 0
    emit "-- reg2reg: no paths"
    emit "failing start points: 0"
    emit "start points listed: 0"
    return
  }
  set rows [start_points $delay $scene reg2reg]
  set start_result($delay) $rows
  set start_covered($delay) $covered
  emit "-- reg2reg, worst path of each start point"
  emit "registers timed alone: $searched of $registers"
  if {$stopped} {
    emit "search stopped at $searched registers, so start points may be missing"
  }

  # Both searches must agree on the group's worst slack and its failing endpoints.
  lassign $group_result($delay,reg2reg) group_worst group_failing
  set worst [expr {[llength $rows] > 0 ? [lindex $rows 0 2] : {}}]
  emit [format "worst slack: %s ps, group %s ps" [slack_value $worst] [slack_value $group_worst]]
  emit [format "failing endpoints: %d, group %d" $covered [expr {$group_failing + 0}]]
  emit "failing start points: [count_failing_rows $rows]"
  emit "start points listed: [llength $rows]"
  emit "    slack  failing  start point -> end point"
  foreach row $rows {
    emit [start_row $row]
  }
}

# The rows of one start point section of another report. A report without the section
# stops this run, so the block report lacks its end and fails its check.
proc report_start_rows {path title} {
  set rows {}
  set covered 0
  set section ""
  set found 0
  set source [open $path]
  while {[gets $source line] >= 0} {
    if {[string match "== *" $line]} {
      set section $line
      if {$line eq $title} {
        set found 1
      }
    } elseif {$section eq $title
              && [regexp {^\s*(-?[0-9.]+)\s+([0-9]+)\s+(\S+) -> (\S+)} $line -> slack count start end]} {
      lappend rows [list $start $end $slack $count]
    } elseif {$section eq $title} {
      regexp {^failing endpoints: ([0-9]+),} $line -> covered
    }
  }
  close $source
  if {!$found} {
    error "no section $title in $path"
  }
  return [list $rows $covered]
}

# SETUP AT THE SLOW CORNER
emit "== setup WC"
emit_groups max WC
emit [format "total negative slack: %.1f ps" [sta::total_negative_slack -max -scene WC]]

emit "== worst setup paths WC"
emit_paths max WC $path_count

emit "== setup start points WC"
emit_start_points max WC

emit "== worst setup path detail WC"
report_checks -path_delay max -scenes WC -format full -group_path_count 2 -digits 1 >> $report

# HOLD AT THE FAST CORNER
# Clocks are ideal before clock tree synthesis, so this is an early look only.
emit "== hold BC"
emit_groups min BC

emit "== worst hold paths BC"
emit_paths min BC 5

emit "== hold start points BC"
emit_start_points min BC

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
      if {$name eq "reg2reg"} {
        set block_reg2reg($delay) $slack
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

  # Start points of this run and of each repeated module's own run, where a module's start
  # point stands once for all its instances.
  foreach {delay title scene} {max setup WC min hold BC} {
    set rows {}
    foreach row $start_result($delay) {
      lappend rows [concat $row [list ""]]
    }
    set all_failing [count_failing_rows $start_result($delay)]
    set all_ends $start_covered($delay)
    foreach {name module_report} $::env(OMP_MODEL_REPORTS) {
      set note "($name own run, each of $instances($name) instances)"
      lassign [report_start_rows $module_report "== $title start points $scene"] module_rows covered
      foreach row $module_rows {
        lappend rows [concat $row [list $note]]
        if {[lindex $row 3] > 0} {
          incr all_failing $instances($name)
        }
      }
      incr all_ends [expr {$covered * $instances($name)}]
    }
    set rows [lsort -real -index 2 $rows]
    set failing_rows [count_failing_rows $rows]
    set rows [lrange $rows 0 [expr {max($start_count, $failing_rows) - 1}]]
    lassign $block_reg2reg($delay) block_worst block_failing
    emit "== block $title start points $scene"
    emit "-- reg2reg of this run and of each repeated module's own run"
    emit [format "worst slack: %s ps, block %s ps" [slack_value [lindex $rows 0 2]] \
      [slack_value $block_worst]]
    emit [format "failing endpoints: %d, block %d" $all_ends [expr {$block_failing + 0}]]
    emit "failing start points: $failing_rows"
    emit "failing start points over all instances: $all_failing"
    emit "start points listed: [llength $rows]"
    emit "    slack  failing  start point -> end point"
    foreach row $rows {
      emit [start_row [lrange $row 0 3] [lindex $row 4]]
    }
  }
}

emit "== reset"
emit "Recovery and removal checks are off before placement: the synchronized reset is one"
emit "unbuffered net to every flop, so no reset path is reported."
emit "== end"
