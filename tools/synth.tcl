# Synthesis and pre-placement timing in gatesyn

# tools/synth.py sets the inputs in the environment. The first Liberty file sets the time unit, so
# the macros' files go last.

foreach name {SYN_OUT SYN_TOP SYN_FILES SYN_THREADS SYN_SDC SYN_LIBS SYN_LEFS SYN_DONT_USE SYN_UNITS} {
  if {![info exists env($name)]} {
    puts stderr "synth.tcl: $name is not set"
    exit 2
  }
}
set out_dir $env(SYN_OUT)
set top $env(SYN_TOP)
set file_list $env(SYN_FILES)
set threads $env(SYN_THREADS)
set sdc_files $env(SYN_SDC)
set lib_files $env(SYN_LIBS)
set lef_files $env(SYN_LEFS)
set dont_use $env(SYN_DONT_USE)
set units $env(SYN_UNITS)
file mkdir $out_dir

# Read a Verilog file list with +incdir+, -f and -F
proc read_file_list {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set base [file dirname [file normalize $path]]
  set handle [open $path r]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.*)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend includes [file join $base $dir]
      }
    } elseif {[regexp {^-F\s+(\S+)$} $line -> nested]} {
      read_file_list [file join $base $nested] sources includes
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_file_list $nested sources includes
    } else {
      lappend sources [file join $base $line]
    }
  }
}

set sources {}
set includes {}
read_file_list $file_list sources includes
puts "synth: [llength $sources] source files, [llength $includes] include folders"

# Libraries and layout views
set_thread_count $threads
foreach lib $lib_files {
  read_liberty $lib
}
set_dont_use $dont_use
foreach lef $lef_files {
  read_lef $lef
}

# Design, with registers kept in their written polarity
set_design_rules -same_polarity
set read_words [list -top $top]
foreach dir $includes {
  lappend read_words -include $dir
}
read_rtl {*}$read_words $sources
link_design $top

# Build the buffer trees of wide nets into the netlist, so that the path reports time them as
# layout will, rather than leaving them to placement
set_layout_estimate -figures {hand_over 0}

# Constraints
foreach sdc $sdc_files {
  read_sdc $sdc
}

# Build
puts "synth: synthesizing $top"
synthesize
write_netlist $out_dir/$top.v

# Reports for the summary script
report_results > $out_dir/results.rpt
report_worst_slack -digits 1 > $out_dir/worst_slack.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_checks -path_count 1000000 -format end -digits 1 > $out_dir/endpoints.rpt
report_checks -path_count 20 -digits 1 > $out_dir/worst_paths.rpt
report_estimate > $out_dir/estimate.rpt
report_memories > $out_dir/memories.rpt

# Find the worst endpoint of each unit instance; top-level outputs count as the unit "ports"
set handle [open $out_dir/endpoints.rpt r]
set worst_end [dict create]
while {[gets $handle line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack} $line -> end_name]} {
    continue
  }
  set unit ports
  if {[regexp {^([A-Za-z0-9_]+)\.} $end_name -> prefix]} {
    set unit $prefix
  } elseif {[string first / $end_name] >= 0} {
    set unit top
  }
  if {![dict exists $worst_end $unit]} {
    dict set worst_end $unit $end_name
  }
}
close $handle

# Report the worst path of each failing register group (indexes dropped), up to 60 groups
set handle [open $out_dir/endpoints.rpt r]
set seen [dict create]
set group_ends {}
while {[gets $handle line] >= 0 && [llength $group_ends] < 60} {
  if {![regexp {^Endpoint (\S+), slack (\S+),} $line -> end_name end_slack]} {
    continue
  }
  if {$end_slack >= 0} {
    break
  }
  regsub -all {\[[0-9]+\]} [lindex [split $end_name \$] 0] {[]} group
  if {![dict exists $seen $group]} {
    dict set seen $group 1
    lappend group_ends $end_name
  }
}
close $handle

# Report one worst path for each group of endpoints and each unit
proc end_objects {names} {
  set objects {}
  foreach name $names {
    if {[string first / $name] >= 0} {
      set objects [concat $objects [get_pins $name]]
    } else {
      set objects [concat $objects [get_ports $name]]
    }
  }
  return $objects
}
if {[llength $group_ends] > 0} {
  report_checks -to [end_objects $group_ends] -path_count [llength $group_ends] -digits 1 > $out_dir/groups.rpt
} else {
  close [open $out_dir/groups.rpt w]
}

# Report the worst path of each unit in full
set unit_ends {}
foreach unit $units {
  if {[dict exists $worst_end $unit]} {
    lappend unit_ends [dict get $worst_end $unit]
  } else {
    puts "synth: no timed endpoint in $unit"
  }
}
report_checks -to [end_objects $unit_ends] -path_count [llength $unit_ends] -digits 1 > $out_dir/units.rpt
puts "synth: reports written to $out_dir"
