# ============================================================================
# rdq_unit.sdc : core clock and port budgets of one unit
# ============================================================================

# ----------------------------------------------------------------------------
# Unit
# ----------------------------------------------------------------------------
# The flow names the unit in DESIGN_NAME, and synthesis is given the same.
if {[info exists ::env(DESIGN_NAME)]} {
    set unit $::env(DESIGN_NAME)
} else {
    set unit [current_design]
}

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# 425 MHz in picoseconds, as the ASAP7 libraries are. A unit without a
# clock port (rdq_pak) is timed against a virtual clock.
set clock_period 2353
if {[llength [get_ports -quiet clk]] > 0} {
    create_clock -name core_clk -period $clock_period [get_ports clk]
} else {
    create_clock -name core_clk -period $clock_period
}
set_clock_uncertainty 60 [get_clocks core_clk]

# ----------------------------------------------------------------------------
# Budget terms
# ----------------------------------------------------------------------------
# Clock to output of DFFHQNx1 with its output inverter, slow and fast
# corner, wire and repeaters between two units at the top, and setup and
# hold of the taking flop. A port of the block itself keeps the budget of
# rdq_top.sdc (40 percent of the cycle late, 5 percent early).
set clock_to_q_max 100
set clock_to_q_min 40
set wire_max       50
set setup_max      30
set hold_max       10
set block_max      [expr {round(0.40 * $clock_period)}]
set block_min      [expr {round(0.05 * $clock_period)}]

# Kinds of budget. For an input, "flop" is a flop of another unit and
# "logic N" is logic whose output settles N ps after the edge. For an
# output, "flop" is a flop of another unit and "logic N" is N ps of logic
# and setup in the taking unit. "block" is a port of rdq_top.
proc budget_delays {direction kind} {
    upvar #0 clock_to_q_max clock_to_q_max clock_to_q_min clock_to_q_min
    upvar #0 wire_max wire_max setup_max setup_max hold_max hold_max
    upvar #0 block_max block_max block_min block_min
    set name [lindex $kind 0]
    if {$name eq "block"} {
        return [list $block_max $block_min]
    }
    if {$direction eq "in"} {
        if {$name eq "flop"} {
            return [list [expr {$clock_to_q_max + $wire_max}] $clock_to_q_min]
        }
        return [list [expr {[lindex $kind 1] + $wire_max}] $clock_to_q_min]
    }
    if {$name eq "flop"} {
        return [list [expr {$setup_max + $wire_max}] [expr {-$hold_max}]]
    }
    return [list [expr {[lindex $kind 1] + $wire_max}] [expr {-$hold_max}]]
}

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# One row per port group: unit, direction, kind, ports, and the stage at
# the top that drives or takes the group. Logic figures are slow-corner
# delays of the unit on the other side, read from its synthesis, rounded
# up to 50 ps.
set port_budgets {
    rdq_iss in  {block}      {issue_* retire_ready trap_ack}
        "host interface of the block"
    rdq_iss in  {flop}       {rst_n}
        "reset synchronizer flop"
    rdq_iss in  {logic 1500} {rf_rdata*}
        "IS read address, then the register file read mux"
    rdq_iss in  {logic 300}  {rf_lq_full rf_sq_full}
        "queue state flops and their full compare"
    rdq_iss in  {flop}       {ldq_wb_*}
        "registered load response"
    rdq_iss in  {logic 1100} {rf_st_accept}
        "mreq_ready of the block and the store queue accept"
    rdq_iss in  {logic 1600} {pak_data_e8 pak_flags_e8}
        "E7 output flops, then the pack logic of E8"
    rdq_iss in  {flop}       {div_ec_valid div_ec_ok}
        "early-commit decision flops of the divide engine"
    rdq_iss out {block}      {issue_ready retire_* iss_obs_*}
        "host interface of the block, or observation nets"
    rdq_iss out {logic 1600} {iss_valid_e1 iss_opcode_e1 iss_format_e1 iss_rm_e1 iss_src*_e1 iss_host_e1}
        "E1 unpack of the operands"
    rdq_iss out {logic 1950} {iss_valid_e2 iss_opcode_e2 iss_format_e2 iss_rm_e2 iss_host_e2}
        "E2 engine start select and align exponent logic"
    rdq_iss out {logic 850}  {iss_valid_e3 iss_opcode_e3 iss_format_e3 iss_rm_e3}
        "E3 align shifter control"
    rdq_iss out {logic 1300} {iss_valid_e4 iss_opcode_e4 iss_format_e4 iss_rm_e4}
        "E4 adder operand select and injection"
    rdq_iss out {flop}       {iss_valid_e5 iss_opcode_e5 iss_format_e5 iss_rm_e5}
        "taken by no unit, timed as if registered"
    rdq_iss out {logic 1650} {iss_valid_e6 iss_opcode_e6 iss_format_e6 iss_rm_e6}
        "E6 rounder format and case split"
    rdq_iss out {logic 750}  {iss_valid_e7 iss_opcode_e7 iss_format_e7 iss_rm_e7}
        "E7 rounder exponent adjust"
    rdq_iss out {logic 1050} {iss_valid_e8 iss_opcode_e8 iss_format_e8 iss_rm_e8}
        "E8 pack, then the result select of IS"
    rdq_iss out {logic 1400} {iss_flush}
        "multiplier drop logic, the deepest taker"
    rdq_iss out {logic 850}  {iss_div_cancel}
        "divide engine cancel"
    rdq_iss out {logic 100}  {iss_trap_enables}
        "early-commit decision of the divide engine"
    rdq_iss out {logic 950}  {rf_raddr*}
        "register file read mux, then operand forwarding"
    rdq_iss out {logic 1050} {rf_wen0 rf_waddr0 rf_wdata0}
        "register file write decode of port 0"
    rdq_iss out {logic 600}  {rf_wen1 rf_waddr1}
        "register file write decode of port 1"
    rdq_iss out {logic 150}  {rf_wdata1}
        "register file write data of port 1"
    rdq_iss out {logic 700}  {iss_ld_* iss_st_*}
        "load and store queue allocation and commit"

    rdq_rf  in  {block}      {mreq_ready mrsp_*}
        "memory interface of the block"
    rdq_rf  in  {flop}       {rst_n}
        "reset synchronizer flop"
    rdq_rf  in  {logic 750}  {rf_raddr*}
        "IS issue decision and source select"
    rdq_rf  in  {logic 650}  {rf_wen0 rf_waddr0 rf_wdata0}
        "commit select at the completion buffer head"
    rdq_rf  in  {logic 350}  {rf_wen1 rf_waddr1}
        "divide engine write-back select"
    rdq_rf  in  {logic 1750} {rf_wdata1}
        "E8 pack of the divide result, passed through the issue unit"
    rdq_rf  in  {logic 950}  {iss_ld_* iss_st_*}
        "IS issue decision and commit of the issue unit"
    rdq_rf  in  {logic 750}  {iss_flush}
        "trap decision at the completion buffer head"
    rdq_rf  out {block}      {mreq_*}
        "memory interface of the block"
    rdq_rf  out {logic 200}  {rf_rdata*}
        "operand forwarding into the E1 flops"
    rdq_rf  out {logic 850}  {rf_lq_full rf_sq_full}
        "IS issue decision"
    rdq_rf  out {logic 250}  {rf_st_accept}
        "report queue placeholder completion"
    rdq_rf  out {logic 900}  {ldq_wb_*}
        "load write-back and forwarding into IS"

    rdq_unp in  {flop}       {rst_n format_e1 data_e1}
        "E1 operand and control flops of the issue unit"
    rdq_unp out {logic 1850} {*_e2}
        "E2 exponent compare of the align unit and engine starts"

    rdq_aln in  {flop}       {rst_n iss_* op0_* op1_*}
        "control line flops and E2 unpack flops"
    rdq_aln out {logic 1500} {aln_*}
        "E4 compound adder first half"

    rdq_add in  {flop}       {rst_n iss_* aln_*}
        "control line flops and E4 align flops"
    rdq_add in  {logic 500}  {mul_*}
        "engine result flops, the divide engine select and the OR at the top"
    rdq_add out {logic 1350} {add_*}
        "E6 rounder case split"

    rdq_rnd in  {flop}       {rst_n iss_* add_*}
        "control line flops and E6 adder flops"
    rdq_rnd out {logic 1800} {rnd_*}
        "E8 pack, then the result select of IS"

    rdq_pak in  {flop}       {rnd_* iss_*}
        "E7 output flops of the rounder and the control line"
    rdq_pak out {logic 300}  {pak_*}
        "result select and operand forwarding of IS"

    rdq_bmul in {flop}       {rst_n iss_valid_e2 iss_opcode_e2 iss_format_e2 iss_rm_e2 iss_host_e2 unp*}
        "control line flops and E2 unpack flops"
    rdq_bmul in {logic 750}  {iss_flush}
        "trap decision at the completion buffer head"
    rdq_bmul out {logic 1650} {bmul_*}
        "OR at the top, then the E4 compound adder first half"

    rdq_dmul in {flop}       {rst_n iss_valid_e2 iss_opcode_e2 iss_format_e2 iss_rm_e2 iss_host_e2 unp*}
        "control line flops and E2 unpack flops"
    rdq_dmul in {logic 750}  {iss_flush}
        "trap decision at the completion buffer head"
    rdq_dmul out {logic 1650} {dmul_*}
        "OR at the top, then the E4 compound adder first half"

    rdq_div in  {flop}       {rst_n iss_valid_e2 iss_opcode_e2 iss_format_e2 iss_rm_e2 iss_host_e2 unp*}
        "control line flops and E2 unpack flops"
    rdq_div in  {logic 700}  {iss_div_cancel}
        "trap decision at the completion buffer head"
    rdq_div in  {logic 200}  {cr_enables}
        "control register flops of the issue unit"
    rdq_div out {logic 1650} {div_sum_e4 div_carry_e4 div_cin_e4 div_sticky_e4 div_sign_e4 div_exp_e4 div_pref_e4 div_spec* div_valid_e4}
        "OR at the top, then the E4 compound adder first half"
    rdq_div out {logic 200}  {div_ec_*}
        "completion buffer early-commit state"
}

# ----------------------------------------------------------------------------
# Apply
# ----------------------------------------------------------------------------
set budgeted {}
foreach {row_unit direction kind patterns reason} $port_budgets {
    if {$row_unit ne $unit} {
        continue
    }
    set ports {}
    foreach pattern $patterns {
        foreach port [get_ports -quiet $pattern] {
            if {[get_name $port] eq "clk"} {
                continue
            }
            set port_direction [get_property $port direction]
            if {($direction eq "in") == ($port_direction eq "input")} {
                lappend ports $port
            }
        }
    }
    if {[llength $ports] == 0} {
        error "port budget of $unit matches no $direction port: $patterns"
    }
    lassign [budget_delays $direction $kind] delay_max delay_min
    if {$direction eq "in"} {
        set_input_delay -max $delay_max -clock core_clk $ports
        set_input_delay -min $delay_min -clock core_clk $ports
    } else {
        set_output_delay -max $delay_max -clock core_clk $ports
        set_output_delay -min $delay_min -clock core_clk $ports
    }
    foreach port $ports {
        lappend budgeted [get_name $port]
    }
}

# Every port but the clock needs a budget.
foreach port [concat [all_inputs] [all_outputs]] {
    set name [get_name $port]
    if {$name ne "clk" && [lsearch -exact $budgeted $name] < 0} {
        error "port $name of $unit has no budget"
    }
}

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# Reset recovery and removal are not timed until the reset net is buffered
# in placement, where a hook of the layout takes this exception off.
if {[llength [get_ports -quiet rst_n]] > 0} {
    set_false_path -from [get_ports rst_n]
}

set_load 2.0 [all_outputs]
