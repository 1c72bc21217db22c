# ============================================================================
# pnr_summary.tcl : routed unit figures per corner
# ============================================================================

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
# Fill, tap and decap cells are left out, so the figures compare with the
# netlist of synthesis.
set block [ord::get_db_block]
set cell_count 0
set cell_area 0.0
set units_per_micron [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set name [$master getName]
    if {[$master isFiller] || [string match TAPCELL* $name] || [string match DECAP* $name]
        || [string match FILLER* $name]} {
        continue
    }
    incr cell_count
    set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]
                         / ($units_per_micron * $units_per_micron)}]
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
set unrouted_names {}
foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins >= 2 && [$net getWire] eq "NULL"} {
        incr unrouted
        lappend unrouted_names [$net getName]
    }
}

# Violations left by the router in its last iteration. A report that is
# not empty but holds no violation line is written as unparsed, which the
# report script fails.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set drc_count missing
if {[file exists $drc_file]} {
    set channel [open $drc_file r]
    set drc_text [read $channel]
    close $channel
    set drc_count [regexp -all -line {^\s*violation type:} $drc_text]
    if {$drc_count == 0 && [string trim $drc_text] ne ""} {
        set drc_count unparsed
    }
}

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------
set summary [open $::env(REPORTS_DIR)/rdq_summary.txt w]
puts $summary [format "%-20s %s" unit $::env(DESIGN_NAME)]
puts $summary [format "%-20s %d" cells $cell_count]
puts $summary [format "%-20s %.3f" area_um2 $cell_area]
puts $summary [format "%-20s %s" drc $drc_count]
puts $summary [format "%-20s %d" unrouted $unrouted]
foreach corner $::env(TIMING_CORNERS) {
    foreach {kind side} {setup max hold min} {
        set wns [worst_slack -$side -corner $corner]
        set tns [total_negative_slack -$side -corner $corner]
        puts $summary [format "%-20s %.1f" ${kind}_wns_$corner $wns]
        puts $summary [format "%-20s %.1f" ${kind}_tns_$corner $tns]
    }
}

# Clocks of each corner's mode
foreach corner $::env(TIMING_CORNERS) {
    set_mode $corner
    foreach clock [all_clocks] {
        puts $summary [format "%-20s %.1f" period_[get_name $clock]_$corner \
                           [get_property $clock period]]
    }
}
set_mode [lindex $::env(TIMING_CORNERS) 0]
close $summary

# Failing paths, for the record of misses
set paths_file $::env(REPORTS_DIR)/rdq_failing_paths.txt
set channel [open $paths_file w]
close $channel
foreach corner $::env(TIMING_CORNERS) {
    foreach side {max min} {
        report_checks -corner $corner -path_delay $side -slack_max 0 \
            -group_path_count 10 -endpoint_path_count 1 -format end >> $paths_file
        report_checks -corner $corner -path_delay $side -slack_max 0 \
            -group_path_count 3 -endpoint_path_count 1 >> $paths_file
    }
}
if {$unrouted > 0} {
    set channel [open $paths_file a]
    puts $channel "unrouted nets: [lrange $unrouted_names 0 49]"
    close $channel
}
