// ============================================================================
// coverage.vlt : Verilator waivers for the coverage build
// ============================================================================
`verilator_config

// Trees held in one vector
// These trees keep every level in one vector or array, so a node reads bits
// of the same vector that it drives. Verilator schedules by whole variable
// and reports a loop, which is absent bit by bit. The cost is simulation
// speed only. Lint does not see these because it stops before scheduling.
lint_off -rule UNOPTFLAT -file "*rtl/rdq_lzc.v"
lint_off -rule UNOPTFLAT -file "*rtl/rdq_aln_shl.v"
lint_off -rule UNOPTFLAT -file "*rtl/rdq_aln_shr.v"
lint_off -rule UNOPTFLAT -file "*rtl/rdq_pfx.v"
lint_off -rule UNOPTFLAT -file "*rtl/rdq_rnd_inc.v"
lint_off -rule UNOPTFLAT -file "*rtl/rdq_ddiv_cpa.v"
lint_off -rule UNOPTFLAT -file "*rtl/rdq_dmul_cpa.v"
lint_off -rule UNOPTFLAT -file "*rtl/rdq_dmul_win.v"
lint_off -rule UNOPTFLAT -file "*rtl/rdq_add_res.v"
lint_off -rule UNOPTFLAT -file "*rtl/rdq_res.v"

// Divider latency in a checker
// The divider checkers look back over their fixed latencies (about 60 cycles
// for binary, 22 and 42 for decimal), which costs simulation speed only.
lint_off -rule TICKCOUNT -file "*rtl/checkers/rdq_bdiv_chk.sv"
lint_off -rule TICKCOUNT -file "*rtl/checkers/rdq_ddiv_chk.sv"

// Elaboration-time function
// ceil_log2 in the leading-zero counter only sizes the tree's localparams, so
// it never runs in simulation. Its lines are taken out of the figure. The
// range must follow the function if the file is edited.
coverage_off -file "*rtl/rdq_lzc.v" -lines 17-28
