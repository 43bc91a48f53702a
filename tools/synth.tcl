lassign $argv top file_list sdc_file out_dir threads dont_use
set libraries [lrange $argv 6 end]

proc list_files {list_file} {
  set files {}
  set folder [file dirname $list_file]
  set channel [open $list_file r]
  set words [regsub -all -line {(//|#).*$} [read $channel] {}]
  close $channel
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    incr index
    switch -- $word {
      -F {
        lappend files {*}[list_files [file join $folder [lindex $words $index]]]
        incr index
      }
      -f {
        lappend files {*}[list_files [lindex $words $index]]
        incr index
      }
      default {
        if {[string match -* $word] || [string match +* $word]} {
          error "$list_file: option $word is not handled"
        }
        lappend files [file normalize [file join $folder $word]]
      }
    }
  }
  return $files
}

proc timing_point {name} {
  if {[string first / $name] < 0} {
    return [get_ports $name]
  }
  return [get_pins $name]
}

# libraries, the macros last
foreach library $libraries {
  if {![file exists $library]} {
    error "missing library $library"
  }
  read_liberty $library
}
set_dont_use $dont_use
set_thread_count $threads

# an equivalence run needs registers that store the source value, and the inner stages as hints
set stages_dir {}
if {[info exists ::env(SYNTH_STAGES)]} {
  set stages_dir $::env(SYNTH_STAGES)
}
if {[info exists ::env(SYNTH_SAME_POLARITY)] && $::env(SYNTH_SAME_POLARITY) eq "1"} {
  set_design_rules -same_polarity
}

# design
read_rtl -top $top {*}[list_files $file_list]
set_keep_hierarchy -all -across
link_design $top
read_sdc $sdc_file

# unit of every top-level instance, taken before the netlist is flattened
set unit_of {}
set instances {top 1}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    regsub {(__[0-9a-f]+)?(\$[0-9]+)?$} [get_property $cell ref_name] {} unit
    dict set unit_of [get_full_name $cell] $unit
    dict incr instances $unit
  }
}

if {$stages_dir eq {}} {
  synthesize -effort medium
} else {
  file delete -force $stages_dir
  synthesize -effort medium -stages $stages_dir
}
write_netlist $out_dir/$top.v

# timing at the constrained period
report_worst_slack -max -as_given > $out_dir/slack.rpt
report_tns -max -as_given >> $out_dir/slack.rpt
report_checks -path_count 10 -as_given > $out_dir/paths.rpt
report_checks -path_count 1000000 -slack_max 0 -format end -as_given > $out_dir/endpoints.rpt

# endpoints within the margin of 10% of the period, counted ahead of the list
set margin_ps 190
set margin_file $out_dir/margin.rpt
report_checks -path_count 1000000 -slack_max $margin_ps -format end -as_given > $margin_file.list
set channel [open $margin_file.list r]
set margin_lines {}
foreach line [split [read $channel] \n] {
  if {[string trim $line] eq {}} {
    continue
  }
  # the tool's words for an empty list
  if {$line eq {no path is found} && $margin_lines eq {}} {
    continue
  }
  if {![regexp {^Endpoint \S+, slack \S+, from \S+$} $line]} {
    error "unparsed line in the margin report: $line"
  }
  lappend margin_lines $line
}
close $channel
file delete $margin_file.list
set channel [open $margin_file w]
puts $channel "endpoints under $margin_ps ps: [llength $margin_lines]"
foreach line $margin_lines {
  puts $channel $line
}
close $channel

# worst path of each failing pair of register groups
set channel [open $out_dir/endpoints.rpt r]
set pairs {}
foreach line [split [read $channel] \n] {
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end_pin slack start_pin]} {
    set pair [regsub -all {\[[0-9]+\]|\$_\w+} "$start_pin $end_pin" {}]
    if {![dict exists $pairs $pair]} {
      dict set pairs $pair [list $start_pin $end_pin]
    }
  }
}
close $channel
set group_file $out_dir/groups.rpt
set channel [open $group_file w]
puts $channel "failing register groups: [dict size $pairs]"
close $channel
dict for {pair pins} $pairs {
  lassign $pins start_pin end_pin
  report_checks -from [timing_point $start_pin] -to [timing_point $end_pin] -as_given >> $group_file
}

report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_cell_usage > $out_dir/cells.rpt

# area by unit, from the leading instance names
set area {}
set count {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set unit top
  dict for {instance module} $unit_of {
    if {[string first "$instance/" $name] == 0} {
      set unit $module
      break
    }
  }
  dict incr count $unit
  if {![dict exists $area $unit]} {
    dict set area $unit 0.0
  }
  dict set area $unit [expr {[dict get $area $unit] + [get_property $cell area]}]
}
set channel [open $out_dir/area.rpt w]
puts $channel [format "%-20s %9s %10s %12s" unit instances cells area_um2]
set total 0.0
foreach unit [lsort [dict keys $area]] {
  puts $channel [format "%-20s %9d %10d %12.1f" $unit [dict get $instances $unit] [dict get $count $unit] \
    [dict get $area $unit]]
  set total [expr {$total + [dict get $area $unit]}]
}
puts $channel [format "%-20s %9s %10d %12.1f" total {} [llength [get_cells *]] $total]
close $channel
report_design_area >> $out_dir/area.rpt
