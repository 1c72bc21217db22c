# ============================================================================
# pnr_align.tcl : laypnr hook, port clock follows the unit's tree
# ============================================================================

# The port budgets are given against a virtual clock that stands for the
# clock at the neighbours' registers. It takes the latency of this unit's
# tree from here on, and the setting is kept in the design database.
align_virtual_clocks -follow
