# Unit synthesis at the slow corner

# Read the arguments
# Sources and parameters are Tcl lists, and the stages folder may be left out.
lassign $argv unit_name top out_dir sdc_file sources parameters stages_dir

# Name the kit views and the cells the layout platform bars
set kit $env(PDK_ROOT)/ihp-sg13g2/libs.ref
set corner slow_1p08V_125C
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

file mkdir $out_dir

proc progress {text} {
  puts "synth: $text"
  flush stdout
}

# Expand file lists, keeping the order of first appearance
proc expand_sources {words} {
  set files {}
  foreach word $words {
    if {[string match *.f $word]} {
      set handle [open $word r]
      set text [read $handle]
      close $handle
      set listed {}
      foreach line [split $text "\n"] {
        set line [string trim [regsub {(//|#).*$} $line {}]]
        if {$line eq ""} {
          continue
        }
        if {[regexp {^-[fF]\s+(\S+)} $line -> nested]} {
          lappend listed $nested
        } else {
          lappend listed $line
        }
      }
      set files [concat $files [expand_sources $listed]]
    } else {
      lappend files $word
    }
  }
  set unique {}
  foreach file $files {
    if {[lsearch -exact $unique $file] < 0} {
      lappend unique $file
    }
  }
  return $unique
}

# Keep synthesizable RTL only
# Simulation models are dropped, so the kit's timing views stand for the SRAM macros.
set rtl_files {}
foreach file [expand_sources $sources] {
  if {[string match rtl/models/* $file] || [string match dv/* $file]} {
    continue
  }
  lappend rtl_files $file
}
progress "$unit_name: $top from [llength $rtl_files] files, parameters {$parameters}"

# Keep the file list for the equivalence reference
set listing [open $out_dir/sources.f w]
puts $listing [join $rtl_files "\n"]
close $listing

# Read cell and macro views
# The standard cell library goes first because the first library sets the units.
read_liberty -dont_use $dont_use $kit/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib
set macro_libs [lsort [glob $kit/sg13g2_sram/lib/RM_IHPSG13_*_$corner.lib]]
read_liberty $macro_libs
read_lef $kit/sg13g2_stdcell/lef/sg13g2_tech.lef $kit/sg13g2_stdcell/lef/sg13g2_stdcell.lef
read_lef [lsort [glob $kit/sg13g2_sram/lef/RM_IHPSG13_*.lef]]

# Set synthesis options
if {[info exists env(SYNTH_THREADS)]} {
  set_thread_count $env(SYNTH_THREADS)
} else {
  set_thread_count 4
}
set_design_rules -same_polarity
set_reset_inputs rst_ni

# Raise the memory limit for the units of SYNTH_MEMORY_LIMITS
# The bitmap lookup's line buffer is a 4,384-bit array of flops by design, over the default
# of 4,096, because each brick reads nine of its words a cycle.
if {[info exists env(SYNTH_MEMORY_LIMITS)]} {
  foreach entry $env(SYNTH_MEMORY_LIMITS) {
    lassign [split $entry =] limit_unit limit_bits
    if {$limit_unit eq $unit_name} {
      progress "$unit_name: memory limit $limit_bits bits"
      set_memory_limit $limit_bits
    }
  }
}

# Aim inside the period
# Synthesis trades any spare time for area, so a run aimed at the full period leaves every
# path just inside it. The aim of 0.95 keeps about 0.5 ns of setup slack for the layout.
if {[info exists env(SYNTH_AIM)]} {
  set aim $env(SYNTH_AIM)
} else {
  set aim 0.95
}
set_layout_estimate -figures [list aim $aim]

# Keep the modules of SYNTH_KEEP_MODULES, each built once with the ports of its text
set kept {}
if {[info exists env(SYNTH_KEEP_MODULES)]} {
  set kept [string trim $env(SYNTH_KEEP_MODULES)]
}
if {$kept ne ""} {
  progress "$unit_name: keeping $kept"
  set_keep_hierarchy -ports {*}$kept
}

# Read the design
set read_options [list -top $top]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options -ignore_assertions {*}$rtl_files

# Read the constraints, which cut the unbuffered reset net
read_sdc $sdc_file

# Synthesize, keeping the stages for the equivalence checker when asked
progress "$unit_name: synthesizing"
if {$stages_dir ne ""} {
  synthesize -stages $stages_dir
} else {
  synthesize
}

# Write reports and netlist
report_results > $out_dir/results.txt
report_checks -path_count 1 -digits 3 > $out_dir/worst_path.txt
report_checks -path_count 2000 -format end -slack_max 0 -digits 3 > $out_dir/failing.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
write_netlist $out_dir/netlist.v

proc read_text {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return $text
}

# Read cell count, area and worst slack
set results [read_text $out_dir/results.txt]
foreach {name pattern} {cells {^cells\s+(\S+)} registers {^registers\s+(\S+)} area {^area\s+(\S+)}} {
  if {![regexp -line $pattern $results -> $name]} {
    error "results.txt has no $name line"
  }
}
set slack [worst_slack]
if {$slack > 1e29} {
  set slack none
} else {
  set slack [format %.3f $slack]
}

# Count the cells of the worst path, leaving out the launching register or macro
set start -
set end -
set depth 0
foreach line [split [read_text $out_dir/worst_path.txt] "\n"] {
  if {[regexp {^Startpoint\s+([^,]+)} $line -> pin]} {
    set start $pin
  } elseif {[regexp {^Endpoint\s+([^,]+)} $line -> pin]} {
    set end $pin
  } elseif {[regexp {\S+/\S+ -> \S+ \(} $line] && ![regexp {/[A-Z_]*CLK -> } $line]} {
    incr depth
  }
}

# List the macros and their area
# A run with kept modules lists each module, then the whole design last, so only the
# last section counts.
set usage [split [read_text $out_dir/cells.txt] "\n"]
set last_section [lsearch -all -regexp $usage {^=== .* ===$}]
if {$last_section ne ""} {
  set usage [lrange $usage [lindex $last_section end] end]
}
set macros {}
set macro_area 0.0
set macro_count 0
foreach line $usage {
  if {[regexp {^\s*(\d+)\s+(\S+)\s+(RM_IHPSG13_\S+)} $line -> count cell_area cell]} {
    lappend macros "${count}x$cell"
    set macro_area [expr {$macro_area + $cell_area}]
    incr macro_count $count
  }
}
if {$macros eq ""} {
  set macros none
}

# Group failing endpoints by register, worst first
proc register_of {pin} {
  regsub {/[A-Za-z_0-9]+(\[\d+\])?$} $pin {} name
  regsub {(\[\d+\])?\$\S*$} $name {} name
  regsub -all {(\mg_[A-Za-z_0-9]*)\[\d+\]} $name {\1[*]} name
  return $name
}

set groups [dict create]
foreach line [split [read_text $out_dir/failing.txt] "\n"] {
  if {![regexp {^Endpoint\s+([^,]+), slack (\S+), from (\S+)} $line -> end_pin path_slack start_pin]} {
    continue
  }
  set key "[register_of $end_pin] <- [register_of $start_pin]"
  if {[dict exists $groups $key]} {
    lassign [dict get $groups $key] worst count
    dict set groups $key [list [expr {min($worst, $path_slack)}] [incr count]]
  } else {
    dict set groups $key [list $path_slack 1]
  }
}
# Sort the groups by their worst slack
set rows {}
dict for {key value} $groups {
  lappend rows [list {*}$value $key]
}
set grouped [open $out_dir/failing_groups.txt w]
foreach row [lsort -real -index 0 $rows] {
  lassign $row worst count key
  puts $grouped [format "%8.3f %5d  %s" $worst $count $key]
}
close $grouped

# Group every timed endpoint by the unit that holds it
# The unit is the first level of the flattened name, and the top's own registers and
# ports count under the top.
proc unit_of {pin top} {
  regsub {/[A-Za-z_0-9]+(\[\d+\])?$} [string trimleft $pin "\\"] {} name
  if {![regexp {^([^./]+)[./]} $name -> unit]} {
    return $top
  }
  regsub {\[\d+\]$} $unit {[*]} unit
  return $unit
}

report_checks -path_count 10000000 -format end -digits 3 > $out_dir/endpoints.txt
set units [dict create]
set unit_failing [dict create]
set endpoints 0
foreach line [split [read_text $out_dir/endpoints.txt] "\n"] {
  if {![string match Endpoint* $line]} {
    continue
  }
  if {![regexp {^Endpoint\s+([^,]+), slack (-?[0-9.]+), from (\S+)$} $line -> end_pin path_slack \
      start_pin]} {
    error "endpoints.txt: line not understood: $line"
  }
  incr endpoints
  set unit [unit_of $end_pin $top]
  if {![dict exists $units $unit]} {
    dict set units $unit [list $path_slack 0 0 $end_pin $start_pin]
  }
  lassign [dict get $units $unit] worst failing count worst_end worst_start
  if {$path_slack < $worst} {
    set worst $path_slack
    set worst_end $end_pin
    set worst_start $start_pin
  }
  if {$path_slack < 0} {
    incr failing
    set key "[register_of $end_pin] <- [register_of $start_pin]"
    if {[dict exists $unit_failing $unit $key]} {
      lassign [dict get $unit_failing $unit $key] group_worst group_count
      dict set unit_failing $unit $key [list [expr {min($group_worst, $path_slack)}] \
          [incr group_count]]
    } else {
      dict set unit_failing $unit $key [list $path_slack 1]
    }
  }
  dict set units $unit [list $worst $failing [incr count] $worst_end $worst_start]
}
if {$endpoints == 0} {
  error "endpoints.txt holds no timed endpoint"
}

set listing [open $out_dir/unit_paths.txt w]
dict for {unit value} $units {
  lassign $value worst failing count worst_end worst_start
  puts $listing [format "%s %.3f %d %d %s %s" $unit $worst $failing $count $worst_end $worst_start]
}
close $listing

# Write the failing register groups of each unit, worst first
set listing [open $out_dir/unit_groups.txt w]
dict for {unit groups_of_unit} $unit_failing {
  set rows {}
  dict for {key value} $groups_of_unit {
    lappend rows [list {*}$value $key]
  }
  foreach row [lsort -real -index 0 $rows] {
    lassign $row worst count key
    puts $listing [format "%s %.3f %d %s" $unit $worst $count $key]
  }
}
close $listing

# Write one record of the figures
set record [open $out_dir/record.txt w]
puts $record "unit=$unit_name"
puts $record "top=$top"
puts $record "parameters=[join $parameters ,]"
puts $record "cells=$cells"
puts $record "registers=$registers"
puts $record "area=$area"
puts $record "macro_area=[format %.1f $macro_area]"
puts $record "macro_count=$macro_count"
puts $record "kept=[join $kept ,]"
puts $record "slack=$slack"
puts $record "start=$start"
puts $record "end=$end"
puts $record "depth=$depth"
puts $record "macros=[join $macros ,]"
close $record
progress "$unit_name: $cells cells, area $area, worst slack $slack"
