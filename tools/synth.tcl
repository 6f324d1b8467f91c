# ----------------------------------------------------------------------------
# synth.tcl : gatesyn run for the whole design on ASAP7
# ----------------------------------------------------------------------------

# Called as: gatesyn tools/synth.tcl top=T files=F.f sdc=S.sdc macros=M.txt
#            out=DIR [threads=N] [include=DIR] [reset=PORT] [stages=DIR]

# ============================================================================
# Arguments
# ============================================================================

array set arg {threads 1 include rtl/include reset rst_ni}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "argument not of the form key=value: $word"
  }
  set arg($key) $value
}
foreach key {top files sdc macros out} {
  if {![info exists arg($key)]} {
    error "missing argument $key="
  }
}

set platform_dir $::env(FLOW_HOME)/platforms/asap7
set lib_dir      $platform_dir/lib/NLDM
file mkdir $arg(out)

# ============================================================================
# File list
# ============================================================================

# Reads a .f list: sources, nested -f and -F lists, +incdir+, -I and
# +define+. Paths count from the current folder, under -F from the list.
proc read_file_list {path sources_var includes_var defines_var} {
  upvar $sources_var sources $includes_var includes $defines_var defines
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    lappend words {*}$line
  }
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      read_file_list [lindex $words [incr index]] sources includes defines
    } elseif {$word eq "-F"} {
      read_file_list [file join [file dirname $path] [lindex $words [incr index]]] \
        sources includes defines
    } elseif {[regexp {^\+incdir\+(.*)$} $word -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] { lappend includes $dir }
    } elseif {[regexp {^-I(.+)$} $word -> dir]} {
      lappend includes $dir
    } elseif {[regexp {^\+define\+(.*)$} $word -> names]} {
      foreach name [split [string trimright $names +] +] { lappend defines $name }
    } elseif {$word ne ""} {
      lappend sources $word
    }
  }
}

proc read_name_list {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set names {}
  foreach line [split $text "\n"] {
    regsub {#.*$} $line {} line
    set line [string trim $line]
    if {$line ne ""} { lappend names $line }
  }
  return $names
}

set sources  {}
set includes [list $arg(include)]
set defines  {}
read_file_list $arg(files) sources includes defines
set macros [read_name_list $arg(macros)]

# ============================================================================
# Libraries
# ============================================================================

# Slow corner, regular threshold. The first file sets the time unit (ps), so
# the macros, whose files are in ns, come last.
foreach group {AO INVBUF OA SEQ SIMPLE} {
  set files [lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]]
  read_liberty [lindex $files end]
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# ============================================================================
# Design and constraints
# ============================================================================

set read_options [list -top $arg(top)]
foreach dir $includes { lappend read_options -include $dir }
foreach name $defines { lappend read_options -define $name }
read_rtl {*}$read_options {*}$sources

# Macros stay even where nothing reads them yet (spare rows before remap),
# so that the netlist and floorplan hold every macro of the wrapper.
set_design_rules -same_polarity -no_loops -keep_macros
set_reset_inputs $arg(reset)
set_thread_count $arg(threads)
read_sdc $arg(sdc)

# The inner stages guide the equivalence check of the netlist.
if {[info exists arg(stages)]} {
  synthesize -stages $arg(stages)
} else {
  synthesize
}

# ============================================================================
# Reports
# ============================================================================

proc pins_of_macros {macros direction} {
  set pins {}
  foreach macro $macros {
    foreach cell [get_cells -quiet -hierarchical -filter "ref_name == $macro"] {
      foreach pin [get_pins -quiet -of_objects $cell -filter "direction == $direction"] {
        if {$direction eq "input" && [get_property $pin is_clock]} { continue }
        lappend pins $pin
      }
    }
  }
  return $pins
}

proc macro_clock_pins {macros} {
  set pins {}
  foreach macro $macros {
    foreach cell [get_cells -quiet -hierarchical -filter "ref_name == $macro"] {
      foreach pin [get_pins -quiet -of_objects $cell -filter "is_clock == 1"] {
        lappend pins $pin
      }
    }
  }
  return $pins
}

set register_clocks [all_registers -clock_pins]
set register_data   [all_registers -data_pins]
set macro_clocks    [macro_clock_pins $macros]
set macro_inputs    [pins_of_macros $macros input]
set data_inputs     [all_inputs -no_clocks]
set data_outputs    [all_outputs]

# Path groups by start and end: name, from, to
set groups [list \
  [list in2reg  $data_inputs     $register_data] \
  [list in2mem  $data_inputs     $macro_inputs] \
  [list in2out  $data_inputs     $data_outputs] \
  [list reg2reg $register_clocks $register_data] \
  [list reg2mem $register_clocks $macro_inputs] \
  [list reg2out $register_clocks $data_outputs] \
  [list mem2reg $macro_clocks    $register_data] \
  [list mem2mem $macro_clocks    $macro_inputs] \
  [list mem2out $macro_clocks    $data_outputs]]

set macro_count 0
set macro_counts {}
foreach macro $macros {
  set count [llength [get_cells -quiet -hierarchical -filter "ref_name == $macro"]]
  lappend macro_counts $macro $count
  incr macro_count $count
}
set cell_count [llength [get_cells -quiet -hierarchical]]

# Unit of a register or macro by its flat name: the instance of the top
# that the name begins with and, within the first instance of a generated
# group (such as the first bank), the instance below it.
proc unit_of {name} {
  set levels [split $name .]
  set last [expr {[llength $levels] - 1}]
  for {set top 0} {$top < $last} {incr top} {
    if {[string match u_* [lindex $levels $top]]} { break }
  }
  if {$top >= $last} { return [list (top) {}] }
  set unit [join [lrange $levels 0 $top] .]
  if {[string first {[0]} $unit] < 0} { return [list $unit {}] }
  for {set part [expr {$top + 1}]} {$part < $last} {incr part} {
    if {[string match u_* [lindex $levels $part]]} {
      return [list $unit [lindex $levels $part]]
    }
  }
  return [list $unit (own)]
}

# Cells by unit. The netlist is flat and gates have made-up names, so a
# register or macro counts by its name and a gate toward the first unit, in
# name order, whose registers or macro inputs it feeds. Gates that feed
# only ports, and the registers of the top itself, count as (top).
set owner_of [dict create]
foreach cell [concat [all_registers -cells] \
                [get_cells -quiet -hierarchical -filter "is_macro == 1"]] {
  set name [get_full_name $cell]
  dict set owner_of $name [unit_of $name]
}
set sink_pins [dict create]
foreach pin [concat [all_registers -data_pins] [pins_of_macros $macros input]] {
  set name [get_full_name $pin]
  set owner [string range $name 0 [expr {[string last / $name] - 1}]]
  dict lappend sink_pins [unit_of $owner] $pin
}
foreach key [lsort -dictionary [dict keys $sink_pins]] {
  foreach cell [get_fanin -to [dict get $sink_pins $key] -only_cells] {
    set name [get_full_name $cell]
    if {![dict exists $owner_of $name]} {
      dict set owner_of $name $key
    }
  }
}
set unit_cells [dict create]
set part_cells [dict create]
foreach cell [get_cells -quiet -hierarchical] {
  set name [get_full_name $cell]
  set key [expr {[dict exists $owner_of $name] ? [dict get $owner_of $name] : {(top) {}}}]
  lassign $key unit part
  dict incr unit_cells $unit
  if {$part ne ""} {
    dict incr part_cells [list $unit $part]
  }
}

puts "=== results"
report_results
report_cell_usage -flat

# Latest path of each kind by the estimate of the layout (buffers, wires,
# clock tree), which FLOW-040 rests on
puts "=== estimate"
report_estimate -path_count 1

# Worst paths of each group with ideal clocks and unbuffered nets
puts "=== paths"
foreach group $groups {
  lassign $group name from to
  if {[llength $from] == 0 || [llength $to] == 0} { continue }
  puts "--- group $name"
  report_checks -from $from -to $to -group_count 3 -digits 1
}

# Every input bus that reaches an output port without a register, with the
# outputs it reaches. A unit between two others has no time for such a path
# under the port budget of the constraints.
puts "=== input to output"
set input_buses {}
foreach port $data_inputs {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} bus
  if {[lsearch -exact $input_buses $bus] < 0} { lappend input_buses $bus }
}
foreach bus $input_buses {
  set ports [get_ports -quiet [list $bus "${bus}\[*\]"]]
  if {[llength $ports] == 0 || [llength $data_outputs] == 0} { continue }
  puts "--- from $bus"
  report_checks -from $ports -to $data_outputs -group_count 1000 -format end -digits 0 -as_given
}

# One line a group, read by the Makefile and by people
set summary [open $arg(out)/summary.txt w]
puts $summary [format "%-12s %s" design $arg(top)]
puts $summary [format "%-12s %s ps" period [get_property [get_clocks clk] period]]
puts $summary [format "%-12s %d" cells $cell_count]
puts $summary [format "%-12s %d" macros $macro_count]
foreach {macro count} $macro_counts {
  puts $summary [format "  %-24s %d" $macro $count]
}
puts $summary "\ncells by unit"
foreach unit [lsort -dictionary [dict keys $unit_cells]] {
  puts $summary [format "  %-24s %8d" $unit [dict get $unit_cells $unit]]
  foreach key [lsort -dictionary [dict keys $part_cells]] {
    lassign $key owner part
    if {$owner eq $unit} {
      puts $summary [format "    %-22s %8d" $part [dict get $part_cells $key]]
    }
  }
}
close $summary

write_netlist $arg(out)/$arg(top).v
