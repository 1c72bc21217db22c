# ============================================================================
# pnr_reset.tcl : time the reset once it is buffered
# ============================================================================

source [file join [file dirname [info script]] pnr_modes.tcl]

# The reset net is buffered by the design repair of placement, so from
# then on its recovery and removal checks count like any other path.
if {[llength [get_ports -quiet rst_n]] > 0} {
    foreach reset_corner $::env(TIMING_CORNERS) {
        set_mode $reset_corner
        unset_path_exceptions -from [get_ports rst_n]
    }
    set_mode [lindex $::env(TIMING_CORNERS) 0]
}
