# ----------------------------------------------------------------------------
# unit_report.tcl : figures of a routed unit, one per line
# ----------------------------------------------------------------------------

# Runs after the final report of the flow, with the extracted parasitics
# loaded. Writes unit_summary.txt into the reports folder.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]

# ============================================================================
# Cells and area
# ============================================================================

# Fill, tap and end cells are left out of the cell count and the area.
set physical_types {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL ENDCAP ENDCAP_PRE ENDCAP_POST}

set cell_count  0
set macro_count 0
set cell_area   0.0
set macro_area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type   [$master getType]
  set area   [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } elseif {[lsearch -exact $physical_types $type] < 0} {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}

set core        [$block getCoreArea]
set core_area   [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die         [$block getDieArea]
set die_width   [expr {double([$die dx]) / $dbu}]
set die_height  [expr {double([$die dy]) / $dbu}]
set utilization [expr {100.0 * ($cell_area + $macro_area) / $core_area}]

# ============================================================================
# Routing
# ============================================================================

# A signal net with two or more pins and no wire is unrouted.
set signal_nets 0
set unrouted    0
foreach net [$block getNets] {
  if {[$net isSpecial]} { continue }
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} { continue }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# ============================================================================
# Timing
# ============================================================================

set summary [open $::env(REPORTS_DIR)/unit_summary.txt w]
puts $summary [format "%-20s %s" unit $::env(DESIGN_NAME)]
puts $summary [format "%-20s %d" cells $cell_count]
puts $summary [format "%-20s %d" macros $macro_count]
puts $summary [format "%-20s %.1f" cell_area_um2 $cell_area]
puts $summary [format "%-20s %.1f" macro_area_um2 $macro_area]
puts $summary [format "%-20s %.1f" core_area_um2 $core_area]
puts $summary [format "%-20s %.1f x %.1f" die_um $die_width $die_height]
puts $summary [format "%-20s %.1f" utilization_pct $utilization]
puts $summary [format "%-20s %d" signal_nets $signal_nets]
puts $summary [format "%-20s %d" unrouted_nets $unrouted]

foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    # A query that fails leaves "none", which the table counts as a failure.
    set slack none
    catch {
      set path [lindex [find_timing_paths -path_delay $delay -corner $corner \
                          -group_path_count 1 -sort_by_slack] 0]
      if {$path ne ""} {
        set slack [format "%.1f" [get_property $path slack]]
      }
    }
    puts $summary [format "%-20s %s" "${kind}_slack_$corner" $slack]
  }
}
close $summary

# Worst endpoints of each corner, then the worst paths in full, for the
# designers
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set file $::env(REPORTS_DIR)/unit_paths_${corner}_${delay}.rpt
    report_checks -path_delay $delay -corner $corner -group_path_count 20 \
      -endpoint_path_count 1 -sort_by_slack -format end -digits 1 > $file
    report_checks -path_delay $delay -corner $corner -group_path_count 3 \
      -endpoint_path_count 1 -sort_by_slack -fields {fanout} -digits 1 >> $file
  }
}
