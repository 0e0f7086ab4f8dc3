# ARGUMENTS
set usage "usage: gatesyn tools/synth.tcl -top T -list F.f -sdc S.sdc -out DIR -lib L..\
 \[-lef L..\] \[-rc setRC.tcl\] \[-dont_use CELL..\] \[-latch PATTERN\] \[-threads N\] \[-effort E\]\
 \[-stages DIR\]"
set multiple {-lib -lef -dont_use}
set single {-top -list -sdc -out -rc -latch -threads -effort -stages}
set options [dict create -lib {} -lef {} -dont_use {} -rc {} -latch {} -threads 1 -effort medium -stages {}]
if {[llength $argv] % 2} {
  error "synth.tcl: arguments must come in pairs\n$usage"
}
foreach {name value} $argv {
  if {$name in $multiple} {
    dict lappend options $name $value
  } elseif {$name in $single} {
    dict set options $name $value
  } else {
    error "synth.tcl: unknown argument $name\n$usage"
  }
}
foreach name {-top -list -sdc -out} {
  if {![dict exists $options $name]} {
    error "synth.tcl: $name is required\n$usage"
  }
}
if {![llength [dict get $options -lib]]} {
  error "synth.tcl: at least one -lib is required\n$usage"
}
set top [dict get $options -top]
set out [dict get $options -out]
file mkdir $out

# SOURCES
proc read_list {path} {
  set channel [open $path]
  set files {}
  foreach line [split [read $channel] \n] {
    set line [string trim $line]
    if {$line ne "" && ![string match "//*" $line] && ![string match "#*" $line]} {
      lappend files $line
    }
  }
  close $channel
  return $files
}

set sources [read_list [dict get $options -list]]

# LIBRARIES
# The standard cells come first because the first Liberty file sets the units.
set_thread_count [dict get $options -threads]
foreach library [dict get $options -lib] {
  read_liberty $library
}
if {[llength [dict get $options -dont_use]]} {
  set_dont_use [dict get $options -dont_use]
}
foreach lef [dict get $options -lef] {
  read_lef $lef
}
if {[dict get $options -rc] ne ""} {
  flow_source [dict get $options -rc]
}

# DESIGN
set_design_rules -same_polarity -no_loops
set_reset_inputs rst_n
read_rtl -top $top -ignore_assertions {*}$sources
read_sdc [dict get $options -sdc]

# BUILD
# The inner stages guide the equivalence proof and leave the netlist as it is.
set build_options [list -effort [dict get $options -effort]]
if {[dict get $options -stages] ne ""} {
  file delete -force [dict get $options -stages]
  lappend build_options -stages [dict get $options -stages]
}
synthesize {*}$build_options

# TOOL REPORTS
write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 10 -format end > $out/endpoints.txt
report_checks -path_count 10 > $out/paths.txt
report_checks -path_count 100000 -slack_max 0 -format end > $out/failing.txt
report_check_types > $out/design_rules.txt
report_self_check > $out/self_check.txt
write_register_record $out/registers.tsv

# INSTANCE MAP
# Maps each module to its instances and their modules, read from the sources,
# so that a flat cell name can be traced to the module that holds it.
proc strip_comments {text} {
  regsub -all {/\*.*?\*/} $text {} text
  regsub -all -line {//.*$} $text {} text
  return $text
}

proc skip_parens {text start} {
  set depth 0
  set length [string length $text]
  for {set index $start} {$index < $length} {incr index} {
    switch -- [string index $text $index] {
      "(" { incr depth }
      ")" {
        incr depth -1
        if {$depth == 0} {
          return [expr {$index + 1}]
        }
      }
    }
  }
  return $length
}

proc build_instance_map {files} {
  set bodies [dict create]
  foreach file $files {
    set channel [open $file]
    set text [strip_comments [read $channel]]
    close $channel
    foreach {all name} [regexp -all -inline {\mmodule\s+(\w+)} $text] {
      dict set bodies $name $text
    }
  }
  set known [dict keys $bodies]
  set map [dict create]
  dict for {module text} $bodies {
    set children [dict create]
    foreach {whole word_range} [regexp -all -indices -inline {\m(\w+)} $text] {
      set word [string range $text {*}$word_range]
      if {$word ni $known || $word eq $module} {
        continue
      }
      set next [expr {[lindex $word_range 1] + 1}]
      if {[regexp {^\s*#\s*\(} [string range $text $next [expr {$next + 40}]]]} {
        set next [skip_parens $text [string first "(" $text $next]]
      }
      if {[regexp {^\s*(\w+)\s*(\[[^\]]*\])?\s*\(} [string range $text $next [expr {$next + 200}]] -> instance]} {
        dict set children $instance $word
      }
    }
    dict set map $module $children
  }
  return $map
}

# The unit is the innermost module above the flop primitives.
proc owner_of {map top name} {
  regsub {\$.*$} $name {} name
  regsub {/[^/]*$} $name {} name
  set module $top
  set path {}
  set owner [list $top {}]
  foreach part [lrange [split $name .] 0 end-1] {
    regsub {\[.*$} $part {} base
    if {[dict exists $map $module] && [dict exists [dict get $map $module] $base]} {
      set module [dict get [dict get $map $module] $base]
      lappend path $part
      if {$module ni {sal_reg sal_reg_nr}} {
        set owner [list $module [join $path .]]
      }
    } elseif {[llength $path]} {
      lappend path $part
    }
  }
  return $owner
}

set instance_map [build_instance_map $sources]

# SUMMARY
set flat_cells [get_cells *]
set macro_count [dict create]
set macro_area 0.0
set latch_count 0
foreach cell $flat_cells {
  set kind [get_property $cell ref_name]
  if {[get_property $cell is_macro]} {
    dict incr macro_count $kind
    set macro_area [expr {$macro_area + [get_property $cell area]}]
  } elseif {[dict get $options -latch] ne "" && [string match [dict get $options -latch] $kind]} {
    incr latch_count
  }
}

# Flop arrays inside the RAM wrappers, and register words repeated by index
# that add up to more than a macro's worth of flops
set flop_arrays [dict create]
set flop_groups [dict create]
set macro_arrays [dict create]
set record [open $out/registers.tsv]
foreach line [split [read $record] \n] {
  set fields [split $line \t]
  if {[lindex $fields 1] ne "kept"} {
    continue
  }
  set name [lindex $fields 0]
  if {[regexp {^(.*)\.g_flops\.g_word\[} $name -> array]} {
    dict incr flop_arrays $array
  } else {
    regsub {\.q(\[[0-9]+\])?$} $name {} group
    regsub -all {\[[0-9]+\]} $group {[*]} group
    dict incr flop_groups $group
  }
}
close $record
foreach cell $flat_cells {
  if {[get_property $cell is_macro]
      && [regexp {^(.*)\.g_macros\.} [get_full_name $cell] -> array]} {
    dict lappend macro_arrays $array [get_property $cell ref_name]
  }
}

set channel [open $out/results.txt]
set results [read $channel]
close $channel
regexp -line {^cells (\S+)} $results -> cell_count
regexp -line {^registers (\S+)} $results -> register_count
regexp -line {^area (\S+)} $results -> area
regexp -line {^worst slack (\S+)} $results -> netlist_slack
regexp -line {^total negative slack (\S+)} $results -> netlist_tns

set channel [open $out/estimate.txt]
set estimate_slack {}
foreach {all slack} [regexp -all -inline -line {, slack (\S+)$} [read $channel]] {
  if {$estimate_slack eq "" || $slack < $estimate_slack} {
    set estimate_slack $slack
  }
}
close $channel

set summary [open $out/summary.txt w]
puts $summary "build $top"
puts $summary "cells $cell_count"
puts $summary "registers $register_count"
puts $summary [format "area_um2 %.0f" $area]
puts $summary [format "macro_area_um2 %.0f" $macro_area]
puts $summary "latch_cells $latch_count"
puts $summary "estimate_worst_slack_ns $estimate_slack"
puts $summary "netlist_worst_slack_ns $netlist_slack"
puts $summary "netlist_total_negative_slack_ns $netlist_tns"
dict for {kind count} $macro_count {
  puts $summary "macro $kind x$count"
}
dict for {array kinds} $macro_arrays {
  puts $summary "array_in_macros $array [llength $kinds]"
}
dict for {array bits} $flop_arrays {
  set verdict [expr {$bits > 4096 ? "over_4096_bits" : "ok"}]
  puts $summary "array_in_flops $array $bits $verdict"
}
dict for {group bits} $flop_groups {
  if {$bits > 4096 && [string match {*\[\*\]*} $group]} {
    puts $summary "flops_outside_wrappers $group $bits over_4096_bits"
  }
}

# Endpoints of the netlist as written, with the units that hold them
proc read_endpoints {path} {
  set channel [open $path]
  set endpoints {}
  foreach line [split [read $channel] \n] {
    if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
      lappend endpoints [list $end $slack $start]
    }
  }
  close $channel
  return $endpoints
}

proc plain_name {name} {
  regsub {\$[^/]*} $name {} name
  return $name
}

puts $summary "netlist_failing_endpoints [llength [read_endpoints $out/failing.txt]]"
set rank 0
foreach endpoint [read_endpoints $out/endpoints.txt] {
  lassign $endpoint end slack start
  incr rank
  set end_module [lindex [owner_of $instance_map $top $end] 0]
  set start_module [lindex [owner_of $instance_map $top $start] 0]
  puts $summary [format "path %d slack %s from %s (%s) to %s (%s)" \
      $rank $slack [plain_name $start] $start_module [plain_name $end] $end_module]
}

# Failing endpoints grouped by register word, with indices taken out
set groups [dict create]
foreach endpoint [read_endpoints $out/failing.txt] {
  lassign $endpoint end slack start
  regsub -all {\[[0-9]+\]} [plain_name $end] {[*]} group
  if {![dict exists $groups $group]} {
    dict set groups $group [list 0 $end $slack $start]
  }
  dict set groups $group [lreplace [dict get $groups $group] 0 0 \
      [expr {[lindex [dict get $groups $group] 0] + 1}]]
}
set rank 0
set worst_paths [open $out/group_paths.txt w]
close $worst_paths
dict for {group fields} $groups {
  lassign $fields count end slack start
  incr rank
  set end_module [lindex [owner_of $instance_map $top $end] 0]
  set start_module [lindex [owner_of $instance_map $top $start] 0]
  puts $summary [format "group %d slack %s endpoints %d from %s (%s) to %s (%s)" \
      $rank $slack $count [plain_name $start] $start_module $group $end_module]
  if {$rank <= 10} {
    report_checks -to $end >> $out/group_paths.txt
  }
}
close $summary
