# ============================================================================
# pnr_reset.tcl : time the reset once it is buffered
# ============================================================================

# The reset net is buffered by the design repair of placement, so from
# then on its recovery and removal checks count like any other path.
if {[llength [get_ports -quiet rst_n]] > 0} {
    unset_path_exceptions -from [get_ports rst_n]
}
