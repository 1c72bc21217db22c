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

# Instances of each part, at any depth of the unit. A part may be placed
# more than once, and its rows then take the worst time over its
# instances. Below a part nothing is searched, because it was kept whole.
array set part_of {}
proc find_parts {cells} {
    global part_of
    set modules $::env(PARTS)
    foreach cell $cells {
        if {![get_property $cell is_hierarchical]} {
            continue
        }
        set module [get_property $cell ref_name]
        if {[lsearch -exact $modules $module] >= 0} {
            set part_of([get_full_name $cell]) $module
        } else {
            find_parts [get_cells -quiet [get_full_name $cell]/*]
        }
    }
}
find_parts [get_cells *]

set parts {}
foreach module $::env(PARTS) {
    set instances {}
    foreach instance [lsort [array names part_of]] {
        if {$part_of($instance) eq $module} {
            lappend instances $instance
        }
    }
    if {[llength $instances] == 0} {
        error "$unit has no instance of $module"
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

# Innermost part that holds a leaf pin, else the instance of the leaf, else
# the unit
proc owner {name} {
    global part_of unit
    set path [split $name /]
    for {set depth [expr {[llength $path] - 2}]} {$depth > 0} {incr depth -1} {
        set instance [join [lrange $path 0 [expr {$depth - 1}]] /]
        if {[info exists part_of($instance)]} {
            return $instance
        }
    }
    if {[llength $path] > 2} {
        return [join [lrange $path 0 end-2] /]
    }
    return $unit
}

# Leaf pins and ports of the whole net that a net belongs to, through
# every level of the hierarchy. A port's net inside an instance carries
# the port's name, which leads up to the pin of the instance.
proc flat_net {start} {
    set leaves {}
    set ports {}
    array set seen {}
    set queue [list $start]
    while {[llength $queue] > 0} {
        set net [lindex $queue 0]
        set queue [lrange $queue 1 end]
        set name [get_full_name $net]
        if {[info exists seen($name)]} {
            continue
        }
        set seen($name) 1
        foreach pin [get_pins -quiet -of_objects $net] {
            if {[get_property $pin is_hierarchical]} {
                foreach inside [get_nets -quiet [get_full_name $pin]] {
                    lappend queue $inside
                }
            } else {
                lappend leaves $pin
            }
        }
        set slash [string last / $name]
        if {$slash < 0} {
            foreach port [get_ports -quiet -of_objects $net] {
                lappend ports $port
            }
        } else {
            foreach up [get_pins -quiet $name] {
                foreach outside [get_nets -quiet -of_objects $up] {
                    lappend queue $outside
                }
            }
        }
    }
    return [list $leaves $ports]
}

# Latest arrival at an input of a part, taken at the loads inside it, and
# the owners of its drivers.
proc input_arrival {pin instance} {
    set latest ""
    set from {}
    set inside [get_nets -quiet [get_full_name $pin]]
    if {[llength $inside] == 0} {
        return [list "" {}]
    }
    lassign [flat_net $inside] leaves ports
    foreach leaf $leaves {
        set name [owner [get_full_name $leaf]]
        set direction [get_property $leaf direction]
        if {$name eq $instance && $direction eq "input"} {
            set arrival [pin_time $leaf arrival_max]
            if {$arrival ne "" && ($latest eq "" || $arrival > $latest)} {
                set latest $arrival
            }
        } elseif {$name ne $instance && $direction eq "output"} {
            lappend from $name
        }
    }
    foreach port $ports {
        lappend from "port [get_full_name $port]"
    }
    return [list $latest [lsort -unique $from]]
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
    lassign [flat_net $net] leaves ports
    set loads {}
    foreach leaf $leaves {
        set taker [owner [get_full_name $leaf]]
        if {$taker ne $instance && [get_property $leaf direction] eq "input"} {
            lappend loads $leaf $taker
        }
    }
    foreach port $ports {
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
# The file is replaced in one step, because layout runs copy it as they
# start.
set lines [concat [lrange $lines 0 $first] $rows [lrange $lines $last end]]
set channel [open $::env(SDC).new w]
puts -nonewline $channel [join $lines "\n"]
close $channel
file rename -force $::env(SDC).new $::env(SDC)
puts "[llength $rows] rows of part budgets of $unit written to $::env(SDC)"
