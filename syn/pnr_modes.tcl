# ============================================================================
# pnr_modes.tcl : one timing mode for each corner
# ============================================================================

# The virtual clock of the port budgets stands for the clock at the flops
# of the neighbouring units, which sit on the same tree at the same corner.
# A mode carries one latency for that clock, so each corner is timed in a
# mode of its own, and the clock takes that corner's tree latency in hold
# repair and in the final report alike. The stage has read its constraints
# into the one mode that the design starts with, and each corner's mode
# reads a copy of them. The first corner's mode is left as the mode of
# commands, so the constraints that the stage writes come from it.
if {[llength [get_modes]] < 2} {
    set mode_corners $::env(TIMING_CORNERS)
    set mode_sdc $::env(OBJECTS_DIR)/timing_modes.sdc
    write_sdc -no_timestamp $mode_sdc

    # Libraries read so far
    set mode_read {}
    foreach mode_lib [get_libs *] {
        lappend mode_read [file normalize [get_property $mode_lib filename]]
    }

    # Mode and scene of each corner
    foreach mode_corner $mode_corners {
        set mode_libs $::env(${mode_corner}_LIB_FILES)
        foreach mode_file $mode_libs {
            if {[lsearch -exact $mode_read [file normalize $mode_file]] < 0} {
                read_liberty $mode_file
                lappend mode_read [file normalize $mode_file]
            }
        }
        set_mode $mode_corner
        define_scene $mode_corner -mode $mode_corner -liberty $mode_libs
        read_sdc -mode $mode_corner $mode_sdc
    }
    set_mode [lindex $mode_corners 0]

    # The flow's reports name the corners from here on, as several scenes
    # need one named.
    set ::env(CORNERS) $mode_corners

    # Wire values again, so the new scenes have them
    if {[info exists ::env(LAYER_PARASITICS_FILE)] && $::env(LAYER_PARASITICS_FILE) ne ""} {
        source $::env(LAYER_PARASITICS_FILE)
    } else {
        source $::env(PLATFORM_DIR)/setRC.tcl
    }
}
