# ============================================================================
# part_budgets.tcl : port budgets of the parts of a unit
# ============================================================================
# Run in OpenSTA on a netlist of UNIT whose parts were kept with their
# ports: sta -exit syn/part_budgets.tcl, with LIBS, NETLIST, SDC, UNIT and
# PARTS (module names) in the environment. The rows between the markers of
# the unit's parts in SDC are replaced.

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
set unit $::env(UNIT)
foreach library $::env(LIBS) {
    read_liberty $library
}
read_verilog $::env(NETLIST)
link_design $unit
set ::env(DESIGN_NAME) $unit
read_sdc $::env(SDC)

# Pin properties read stale times until a search has run.
find_timing_paths -path_delay min_max

set cycle [expr {2353 - 60}]

# Instances of each part in the unit. A part may be placed more than once,
# and its rows then take the worst time over its instances.
set parts {}
array set part_of {}
foreach module $::env(PARTS) {
    set instances {}
    foreach cell [get_cells *] {
        if {[get_property $cell ref_name] eq $module} {
            lappend instances [get_name $cell]
        }
    }
    if {[llength $instances] == 0} {
        error "$unit has no instance of $module"
    }
    foreach instance $instances {
        set part_of($instance) $module
    }
    lappend parts $module $instances
}

# ----------------------------------------------------------------------------
# Times at a pin
# ----------------------------------------------------------------------------
proc pin_time {pin property} {
    set worst ""
    foreach edge {rise fall} {
        set value [get_property $pin ${property}_$edge]
        if {[string is double -strict $value] && abs($value) < 1e9} {
            if {$worst eq "" || ($property eq "arrival_max" && $value > $worst)
                || ($property ne "arrival_max" && $value < $worst)} {
                set worst $value
            }
        }
    }
    return $worst
}

proc owner {name} {
    global part_of unit
    set first [lindex [split $name /] 0]
    if {[string first / $name] > 0 && [info exists part_of($first)]} {
        return $first
    }
    return $unit
}

# Leaf pins behind a pin of the parent: the pin itself, or the loads of
# the net inside the part that a hierarchical pin leads to.
proc leaf_loads {pin} {
    if {![get_property $pin is_hierarchical]} {
        return [list $pin]
    }
    set inside [get_nets -quiet [get_full_name $pin]]
    if {[llength $inside] == 0} {
        return {}
    }
    return [get_pins -quiet -of_objects $inside -filter "direction == input"]
}

# Latest arrival at an input of a part, taken at the loads inside it, and
# the owner of its driver in the parent.
proc input_arrival {pin instance} {
    set latest ""
    foreach load [leaf_loads_inside $pin] {
        set arrival [pin_time $load arrival_max]
        if {$arrival ne "" && ($latest eq "" || $arrival > $latest)} {
            set latest $arrival
        }
    }
    set from {}
    set net [get_nets -quiet -of_objects $pin]
    if {[llength $net] > 0} {
        foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
            set name [owner [get_full_name $driver]]
            if {$name ne $instance} {
                lappend from $name
            }
        }
        foreach port [get_ports -quiet -of_objects $net] {
            lappend from "port [get_full_name $port]"
        }
    }
    return [list $latest [lsort -unique $from]]
}

proc leaf_loads_inside {pin} {
    set inside [get_nets -quiet [get_full_name $pin]]
    if {[llength $inside] == 0} {
        return {}
    }
    return [get_pins -quiet -of_objects $inside -filter "direction == input"]
}

# Arrival and slack at a load pin or at an output port of the unit, whose
# times are read from the worst path to it.
proc load_times {load is_port} {
    if {$is_port} {
        set path_end [lindex [find_timing_paths -to $load -path_delay max] 0]
        if {$path_end eq ""} {
            return [list "" ""]
        }
        set last [lindex [get_property $path_end points] end]
        return [list [get_property $last arrival] [get_property $path_end slack]]
    }
    return [list [pin_time $load arrival_max] [pin_time $load slack_max]]
}

# Earliest required time at an output of a part, over the loads outside it.
proc output_required {pin instance} {
    set earliest ""
    set takers {}
    set net [get_nets -quiet -of_objects $pin]
    if {[llength $net] == 0} {
        return [list "" {}]
    }
    set loads {}
    foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
        set taker [owner [get_full_name $load]]
        if {$taker eq $instance} {
            continue
        }
        foreach leaf [leaf_loads $load] {
            lappend loads $leaf $taker
        }
    }
    foreach port [get_ports -quiet -of_objects $net] {
        lappend loads $port "port [get_full_name $port]"
    }
    foreach {load taker} $loads {
        lassign [load_times $load [string match "port *" $taker]] arrival slack
        if {$arrival eq "" || $slack eq ""} {
            continue
        }
        set required [expr {$arrival + $slack}]
        if {$earliest eq "" || $required < $earliest} {
            set earliest $required
        }
        lappend takers $taker
    }
    return [list $earliest [lsort -unique $takers]]
}

# ----------------------------------------------------------------------------
# Rows
# ----------------------------------------------------------------------------
# Bits of one bus share a row, with the latest arrival or earliest required
# time of its bits, rounded up to 10 ps.
proc round_up {value} {
    return [expr {int(ceil($value / 10.0)) * 10}]
}

set rows {}
set module_width 0
foreach {module instances} $parts {
    set module_width [expr {max($module_width, [string length $module])}]
}
foreach {module instances} $parts {
    array unset group_time
    array unset group_reason
    array unset group_direction
    foreach instance $instances {
        foreach pin [get_pins $instance/*] {
            set name [lindex [split [get_full_name $pin] /] end]
            regsub {\[[0-9]+\]$} $name "" base
            if {$base eq "clk"} {
                continue
            }
            set direction [get_property $pin direction]
            set group_direction($base) $direction
            if {$base eq "rst_n"} {
                set group_time($base) flop
                set group_reason($base) "reset synchronizer flop"
                continue
            }
            if {$direction eq "input"} {
                lassign [input_arrival $pin $instance] arrival from
                if {$arrival eq ""} {
                    continue
                }
                if {![info exists group_time($base)] || $arrival > $group_time($base)} {
                    set group_time($base) $arrival
                    set group_reason($base) "driven by [join $from {, }]"
                }
            } else {
                lassign [output_required $pin $instance] required takers
                if {$required eq ""} {
                    continue
                }
                set budget [expr {$cycle - $required}]
                if {![info exists group_time($base)] || $budget > $group_time($base)} {
                    set group_time($base) $budget
                    set group_reason($base) "taken by [join $takers {, }]"
                }
            }
        }
    }
    foreach base [lsort [array names group_direction]] {
        set direction [expr {$group_direction($base) eq "input" ? "in" : "out"}]
        if {![info exists group_time($base)]} {
            set kind flop
            set reason [expr {$direction eq "in" ? "constant or undriven in $unit" : "read by nothing in $unit"}]
        } elseif {$group_time($base) eq "flop"} {
            set kind flop
            set reason $group_reason($base)
        } else {
            set kind [list logic [round_up [expr {max($group_time($base), 0)}]]]
            set reason $group_reason($base)
        }
        lappend rows [format "    %-*s %-3s %-12s %-30s \"%s\"" $module_width $module $direction \
            "{$kind}" "{$base}" $reason]
    }
}

# ----------------------------------------------------------------------------
# Splice into the constraints
# ----------------------------------------------------------------------------
# The block of the unit is named after it without its prefix, for example
# bmul_part_budgets for rdq_bmul.
regsub {^rdq_} $unit "" short_name
set begin_marker "set ${short_name}_part_budgets \{"
set end_marker "\}"
set channel [open $::env(SDC) r]
set lines [split [read $channel] "\n"]
close $channel
set first [lsearch -exact $lines $begin_marker]
if {$first < 0} {
    error "$::env(SDC) has no line '$begin_marker'"
}
set last [lsearch -exact -start $first $lines $end_marker]
if {$last < 0} {
    error "$::env(SDC) has no end of the part budgets of $unit"
}
set lines [concat [lrange $lines 0 $first] $rows [lrange $lines $last end]]
set channel [open $::env(SDC) w]
puts -nonewline $channel [join $lines "\n"]
close $channel
puts "[llength $rows] rows of part budgets of $unit written to $::env(SDC)"
