# ============================================================================
# pnr_align.tcl : laypnr hook, port clock follows the unit's tree
# ============================================================================

# The port budgets are given against a virtual clock that stands for the
# clock at the neighbours' registers. It takes the latency of this unit's
# tree from here on, and the setting is kept in the design database. Each
# corner is timed in a mode of its own (syn/pnr_modes.tcl), and the clock
# of each mode follows the tree at that corner.
align_virtual_clocks -follow
