// ============================================================================
// rdq_chk.vlt : Verilator waivers for the bound checkers
// ============================================================================
`verilator_config

// Reset in disable iff
// A property clocked on clk with disable iff (!rst_n) counts as a synchronous
// use of the asynchronous reset. The checkers only observe, and the shipped
// build is linted without these waivers, so a flop that mixes both is caught.
// The checkers disable on the synchronized reset, which names rst_sync_q.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/rdq_rst_sync.v" -match "*rst_sync_q*"

// Divider latency in a repetition
// The binary divider's fixed latency is written as one repetition of about
// 60 cycles, which is the property being checked.
lint_off -rule TICKCOUNT -file "*rtl/checkers/rdq_bdiv_chk.sv"

// Decimal divide latency in a repetition
// The decimal divide and square root latencies are written as repetitions
// and $past depths of 22 and 42 cycles, which are the properties checked.
lint_off -rule TICKCOUNT -file "*rtl/checkers/rdq_ddiv_chk.sv"

// Start value of the first-reset flag
// Every checker declares its first-reset flag with a start value, which the
// random start of two-state runs keeps, and sets it at the first clock edge
// in reset. An initial block could race that edge at time zero.
lint_off -rule PROCASSINIT -file "*rtl/checkers/*" -match "*'chk_reset_seen'*"

// Unread covergroup members
// Every covergroup gets option structures and coverage functions as
// members that nothing reads in this build.
lint_off -rule UNUSEDSIGNAL -file "*rtl/checkers/rdq_cov_chk.sv" -match "*'__Vint'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/checkers/rdq_cov_chk.sv" -match "*'option'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/checkers/rdq_cov_chk.sv" -match "*'type_option'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/checkers/rdq_cov_chk.sv" -match "*'covered_bins'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/checkers/rdq_cov_chk.sv" -match "*'total_bins'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/checkers/rdq_cov_chk.sv" -match "*'name'*"
