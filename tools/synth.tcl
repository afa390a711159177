# Synthesis of one top

proc fail {message} {
  puts stderr "ERROR: synth: $message"
  exit 1
}

proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    fail "$name is not set"
  }
  return $default
}

# Read a file list
# Sources, +incdir+ and +define+ entries, and nested -f lists are understood.
proc read_file_list {path} {
  if {![file exists $path]} {
    fail "file list $path is missing"
  }
  set channel [open $path]
  set text [read $channel]
  close $channel
  set sources {}
  set includes {}
  set defines {}
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    lappend words {*}[regexp -all -inline {\S+} $line]
  }
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      lassign [read_file_list [lindex $words $index]] nested_sources nested_includes nested_defines
      lappend sources {*}$nested_sources
      lappend includes {*}$nested_includes
      lappend defines {*}$nested_defines
    } elseif {[string match {+incdir+*} $word]} {
      foreach folder [split [string range $word 8 end] +] {
        if {$folder ne ""} { lappend includes $folder }
      }
    } elseif {[string match {+define+*} $word]} {
      foreach define [split [string range $word 8 end] +] {
        if {$define ne ""} { lappend defines $define }
      }
    } elseif {[string match {-*} $word] || [string match {+*} $word]} {
      fail "$path: option $word is not understood"
    } else {
      lappend sources $word
    }
  }
  return [list $sources $includes $defines]
}

# Check a report
proc check_report {path pattern what} {
  if {![file exists $path] || [file size $path] == 0} {
    fail "report $path is missing or empty"
  }
  set channel [open $path]
  set text [read $channel]
  close $channel
  if {![regexp -- $pattern $text]} {
    fail "report $path has no $what"
  }
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
set sdc [setting SYNTH_SDC]
file mkdir $out

# Read libraries
# Macro libraries come last because the first library sets the time unit.
set_thread_count [setting SYNTH_THREADS 1]
foreach lib [setting SYNTH_LIBS] {
  read_liberty $lib
}
foreach lib [setting SYNTH_MACRO_LIBS none] {
  if {$lib ne "none"} { read_liberty $lib }
}
read_lef -tech [setting SYNTH_TECH_LEF]
read_lef [setting SYNTH_CELL_LEF]
foreach lef [setting SYNTH_MACRO_LEFS none] {
  if {$lef ne "none"} { read_lef $lef }
}
set_dont_use [setting SYNTH_DONT_USE none]
set_design_rules -same_polarity

# Read the design
lassign [read_file_list [setting SYNTH_FLIST]] sources includes defines
set options [list -top $top]
foreach folder $includes { lappend options -include $folder }
foreach define $defines { lappend options -define $define }
foreach param [setting SYNTH_PARAMS none] {
  if {$param ne "none"} { lappend options -parameter $param }
}
read_rtl {*}$options {*}$sources
read_sdc $sdc
if {[llength [all_clocks]] == 0} {
  fail "the constraints create no clock on the ports of $top"
}

# Build repeated modules flat
# In a design as large as a tile, gatesyn builds each repeated module (the
# input buffers, the links, the NI's crossing FIFOs) once, against time budgets
# at its ports, and optimizes nothing across those borders. The tile then missed
# the mesh clock by about 900 ps on allocator paths that miss by under 300 ps in
# the router alone.
# A request for register copies makes it build them flat. The fan-out limit is
# above that of any register, so nothing is copied, and the register check
# below fails the run if a copy appears.
set_register_copies -max_fanout 1000000

synthesize

# Write reports
report_results > $out/results.txt
report_estimate -path_count 5 > $out/estimate.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_checks -path_count 10 > $out/worst_paths.txt
report_checks -format end -path_count 200 > $out/endpoints.txt
write_netlist $out/$top.v

check_report $out/results.txt {(?i)slack} "slack"
check_report $out/cells.txt {(?i)area} "cell area"
check_report $out/area.txt {[0-9]} "area figure"
check_report $out/estimate.txt {(?i)slack} "estimated path"
check_report $out/worst_paths.txt {(?i)slack} "worst path"
check_report $out/endpoints.txt {(?i)slack} "endpoint list"

# Find the timing objects of stage patterns
# A pattern names cells, else pins, else ports. One that names nothing fails
# the run, because the stage would be reported on fewer paths than it lists.
proc stage_objects {stage patterns} {
  set objects {}
  foreach pattern $patterns {
    set found [get_cells -quiet $pattern]
    if {[llength $found] == 0} { set found [get_pins -quiet $pattern] }
    if {[llength $found] == 0} { set found [get_ports -quiet $pattern] }
    if {[llength $found] == 0} {
      fail "stage $stage: $pattern matches no cell, pin or port"
    }
    lappend objects {*}$found
  }
  return $objects
}

# Report each pipeline stage
# A stage file line holds a stage name and the patterns where the stage ends.
# Patterns before a lone -> name where the stage starts.
set stage_file [setting SYNTH_STAGES none]
file delete {*}[glob -nocomplain $out/stage_*.txt]
if {$stage_file ne "none"} {
  set channel [open $stage_file]
  set lines [split [read $channel] "\n"]
  close $channel
  foreach line $lines {
    regsub {#.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    if {[llength $words] < 2} { continue }
    set stage [lindex $words 0]
    set split [lsearch -exact $words ->]
    set options {}
    if {$split < 0} {
      set end_patterns [lrange $words 1 end]
    } else {
      set start_patterns [lrange $words 1 [expr {$split - 1}]]
      set end_patterns [lrange $words [expr {$split + 1}] end]
      if {[llength $start_patterns] == 0 || [llength $end_patterns] == 0} {
        fail "stage $stage: -> needs patterns on both sides"
      }
      lappend options -from [stage_objects $stage $start_patterns]
    }
    set ends [stage_objects $stage $end_patterns]
    report_checks {*}$options -to $ends > $out/stage_$stage.txt
    check_report $out/stage_$stage.txt {(?i)slack} "worst path of stage $stage"
    puts "synth: stage $stage: [llength $ends] ends, report $out/stage_$stage.txt"
  }
}

# Report each unit
# The first level of a register name is its unit instance, so the worst path
# into each unit stands in for the stage where no stage file exists.
set groups [dict create]
foreach register [all_registers -cells] {
  set name [get_full_name $register]
  if {[regexp {_copy[0-9]+} $name]} {
    fail "register $name is a copy, which equivalence checking cannot pair"
  }
  if {[regexp {^([^.]+)\.} $name -> unit]} {
    dict lappend groups $unit $register
  }
}
file delete {*}[glob -nocomplain $out/unit_*.txt]
dict for {unit registers} $groups {
  set file_name [regsub -all {[^A-Za-z0-9_]} $unit _]
  report_checks -to $registers > $out/unit_$file_name.txt
  check_report $out/unit_$file_name.txt {(?i)slack} "worst path into $unit"
}
puts "synth: worst path into each of [dict size $groups] units in $out/unit_*.txt"

puts "synth: reports and netlist in $out"
