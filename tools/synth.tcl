# ============================================================================
# synth.tcl : gatesyn synthesis and setup timing of one top
# ============================================================================
# Run as: gatesyn tools/synth.tcl -top T -out DIR -sdc FILE -libs {..} [options] SOURCES..
# SOURCES are Verilog files, -f lists, -I DIR and +incdir+DIR words.

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------
array set option {
    -top        ""
    -out        ""
    -sdc        ""
    -libs       ""
    -lefs       ""
    -wire_rc    ""
    -dont_use   ""
    -tie_high   ""
    -tie_low    ""
    -keep       ""
    -keep_mode  -across
    -stages     ""
    -threads    1
    -effort     medium
    -goal       balanced
    -paths      20
}

set words $argv
set sources {}
while {[llength $words] > 0} {
    set word [lindex $words 0]
    if {[info exists option($word)]} {
        if {[llength $words] < 2} {
            puts stderr "synth.tcl: $word needs a value"
            exit 2
        }
        set option($word) [lindex $words 1]
        set words [lrange $words 2 end]
    } else {
        lappend sources $word
        set words [lrange $words 1 end]
    }
}

foreach name {-top -out -sdc -libs} {
    if {$option($name) eq ""} {
        puts stderr "synth.tcl: $name is required"
        exit 2
    }
}

# ----------------------------------------------------------------------------
# File lists
# ----------------------------------------------------------------------------
# Lists are read as the simulator reads them: paths count from the current
# folder, and // or # starts a comment.
set rtl_files {}
set include_dirs {}

proc add_words {words} {
    global rtl_files include_dirs
    set count [llength $words]
    for {set index 0} {$index < $count} {incr index} {
        set word [lindex $words $index]
        if {$word eq "-f" || $word eq "-F"} {
            incr index
            read_list [lindex $words $index]
        } elseif {$word eq "-I"} {
            incr index
            lappend include_dirs [lindex $words $index]
        } elseif {[string match "-I*" $word]} {
            lappend include_dirs [string range $word 2 end]
        } elseif {[string match "+incdir+*" $word]} {
            foreach dir [split [string range $word 8 end] +] {
                if {$dir ne ""} {
                    lappend include_dirs $dir
                }
            }
        } elseif {[string match "-*" $word] || [string match "+*" $word]} {
            puts stderr "synth.tcl: source word $word is not understood"
            exit 2
        } else {
            lappend rtl_files $word
        }
    }
}

proc read_list {path} {
    if {![file readable $path]} {
        puts stderr "synth.tcl: file list $path cannot be read"
        exit 2
    }
    set channel [open $path r]
    set words {}
    foreach line [split [read $channel] "\n"] {
        regsub {(//|#).*$} $line "" line
        foreach word [regexp -all -inline {\S+} $line] {
            lappend words $word
        }
    }
    close $channel
    add_words $words
}

add_words $sources

if {[llength $rtl_files] == 0} {
    puts stderr "synth.tcl: no source file given"
    exit 2
}
foreach path [concat $rtl_files $option(-sdc) $option(-libs) $option(-lefs) $option(-wire_rc)] {
    if {![file readable $path]} {
        puts stderr "synth.tcl: $path cannot be read"
        exit 2
    }
}

# ----------------------------------------------------------------------------
# Output folder
# ----------------------------------------------------------------------------
set top $option(-top)
set out $option(-out)
file mkdir $out

set netlist_file  [file join $out $top.v]
set timing_file   [file join $out timing.rpt]
set endpoint_file [file join $out endpoints.rpt]
set results_file  [file join $out results.rpt]
set estimate_file [file join $out estimate.rpt]
set cells_file    [file join $out cells.rpt]
set rules_file    [file join $out design_rules.rpt]
set summary_file  [file join $out summary.txt]

# Old reports go first, so a failed run leaves none that looks current.
foreach path [list $netlist_file $timing_file $endpoint_file $results_file \
                  $estimate_file $cells_file $rules_file $summary_file] {
    file delete -force $path
}
if {$option(-stages) ne ""} {
    file delete -force $option(-stages)
}

set start_ms [clock milliseconds]

# ----------------------------------------------------------------------------
# Libraries and wires
# ----------------------------------------------------------------------------
# The first Liberty file sets the units, which are picoseconds on ASAP7.
read_liberty -dont_use $option(-dont_use) $option(-libs)
if {$option(-lefs) ne ""} {
    read_lef $option(-lefs)
}
if {$option(-wire_rc) ne ""} {
    flow_source $option(-wire_rc)
}

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
# Registers keep the polarity of the RTL so the netlist can be checked for
# equivalence register by register.
set_design_rules -same_polarity
set_thread_count $option(-threads)
if {$option(-tie_high) ne "" && $option(-tie_low) ne ""} {
    set_tie_cells -high $option(-tie_high) -low $option(-tie_low)
}
if {$option(-keep) ne ""} {
    set_keep_hierarchy $option(-keep_mode) $option(-keep)
}

# ----------------------------------------------------------------------------
# Design and constraints
# ----------------------------------------------------------------------------
set read_words [list -top $top]
foreach dir $include_dirs {
    lappend read_words -include $dir
}
read_rtl {*}$read_words $rtl_files
read_sdc $option(-sdc)

# The inner stages guide the equivalence check and leave the netlist as it is.
set synth_words [list -effort $option(-effort) -goal $option(-goal)]
if {$option(-stages) ne ""} {
    lappend synth_words -stages $option(-stages)
}
synthesize {*}$synth_words

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
write_netlist $netlist_file
report_results > $results_file
report_checks -path_count $option(-paths) > $timing_file
report_checks -path_count 1000 -format end > $endpoint_file
report_estimate -path_count 4 > $estimate_file
report_cell_usage > $cells_file
report_check_types > $rules_file

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
proc file_text {path} {
    if {![file exists $path] || [file size $path] == 0} {
        return ""
    }
    set channel [open $path r]
    set text [read $channel]
    close $channel
    return $text
}

set missing {}
foreach path [list $netlist_file $timing_file $results_file $estimate_file $cells_file] {
    if {[file_text $path] eq ""} {
        lappend missing $path
    }
}
if {[llength $missing] > 0} {
    puts stderr "synth.tcl: missing or empty: [join $missing {, }]"
    exit 1
}

set results [file_text $results_file]
foreach key {cells registers area} {
    if {![regexp -line "^$key\\s+(\\S+)" $results -> value($key)]} {
        puts stderr "synth.tcl: $results_file has no $key line"
        exit 1
    }
}

# Worst path of the timing report, the first block of the file, as the
# netlist stands before layout repair. A line with an arrow is one cell.
set timing [file_text $timing_file]
set first_block [lindex [regexp -all -inline {Endpoint[^\n]*\n(?:[^\n]+\n)+} $timing] 0]
if {![regexp {Endpoint ([^ ,]+),} $first_block -> end_point] ||
    ![regexp {Startpoint ([^ ,]+)} $first_block -> start_point]} {
    puts stderr "synth.tcl: $timing_file holds no timed path"
    exit 1
}
set levels 0
set cell_delays {}
foreach line [split $first_block "\n"] {
    if {[regexp {^\s*(\S+)\s+\S+\s+\S+\s+.*->.*\((\S+)\)} $line -> delay cell]} {
        incr levels
        lappend cell_delays "$cell [format %.0f $delay]"
    }
}

# The estimate of the layout gives a slack per path kind; the least counts.
set estimate_slack ""
set estimate_path ""
set path_pattern {Path from (\S+) to (\S+): [^\n]*slack (-?[0-9.]+)}
foreach {match from to slack} [regexp -all -inline $path_pattern [file_text $estimate_file]] {
    if {$estimate_slack eq "" || $slack < $estimate_slack} {
        set estimate_slack $slack
        set estimate_path "$from -> $to"
    }
}
if {$estimate_slack eq ""} {
    puts stderr "synth.tcl: $estimate_file holds no slack"
    exit 1
}

set report_slack [worst_slack -max]
set report_tns   [total_negative_slack -max]
set seconds      [expr {([clock milliseconds] - $start_ms) / 1000.0}]
set verdict      [expr {$estimate_slack < 0 ? "violated" : "met"}]

set channel [open $summary_file w]
puts $channel [format "%-22s %s" top $top]
puts $channel [format "%-22s %s" constraints $option(-sdc)]
puts $channel [format "%-22s %s" cells $value(cells)]
puts $channel [format "%-22s %s" registers $value(registers)]
puts $channel [format "%-22s %s" area_um2 $value(area)]
puts $channel [format "%-22s %.1f" slack_ps $estimate_slack]
puts $channel [format "%-22s %s" slack_path $estimate_path]
puts $channel [format "%-22s %s" setup $verdict]
puts $channel [format "%-22s %.1f" unrepaired_slack_ps $report_slack]
puts $channel [format "%-22s %.1f" unrepaired_tns_ps $report_tns]
puts $channel [format "%-22s %s" unrepaired_start $start_point]
puts $channel [format "%-22s %s" unrepaired_end $end_point]
puts $channel [format "%-22s %s" unrepaired_levels $levels]
puts $channel [format "%-22s %s" unrepaired_cells [join $cell_delays {, }]]
puts $channel [format "%-22s %.1f" seconds $seconds]
close $channel

puts [file_text $summary_file]

# The verdict follows the estimate of the layout, which counts the wires, the
# clock tree and the fan-out buffers that layout repair adds. The timing
# report has none of these buffers, so its slack is listed beside it.
if {$verdict ne "met"} {
    puts stderr "synth.tcl: setup timing of $top is violated, see $timing_file"
    exit 1
}
