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
# 425 MHz in picoseconds, as the ASAP7 libraries are. Port delays are
# given against the virtual clock io_clk, which stands for the clock at
# the flops of the neighbouring units. The layout gives it the latency of
# this unit's own tree at each corner, as the trees of the top are balanced
# and a neighbour's flops are on the same tree at the same corner.
# Jitter does not touch hold, which is checked on one edge, so hold keeps
# only 20 ps of skew between units.
set clock_period 2353
create_clock -name io_clk -period $clock_period
if {[llength [get_ports -quiet clk]] > 0} {
    create_clock -name core_clk -period $clock_period [get_ports clk]
}
set_clock_uncertainty -setup 60 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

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
#
# The ports of the error checks and the E8 pack result into the issue unit
# are budgeted as pairs instead. The latest arrival that the driver's
# output row allows must be no later than the arrival that the taker's
# input row assumes, so that the two layouts together fit one cycle. The
# driver's output figure plus the taker's input figure must therefore
# reach 2243 ps, the period less the setup uncertainty and one wire, where
# a flop input row counts as 100 ps. The rows of the issue unit were kept
# and the other side was raised.
#
# Three pairs keep their earlier rows, because the raised output rows could
# not be met. rf_st_error leaves the register file about 585 ps after the
# edge at WC, behind the word parity and the send select of the store
# queue, against the 400 ps of logic that the issue unit assumes. The flop
# driven ldq_wb_par and add_chk_e8 reach their ports about 145 ps after the
# edge, against the 100 ps of a flop input row.
set port_budgets {
    rdq_iss in  {block}      {issue_* retire_ready trap_ack}
        "host interface of the block"
    rdq_iss in  {flop}       {rst_n}
        "reset synchronizer flop"
    rdq_iss in  {logic 1500} {rf_rdata* rf_rpar*}
        "IS read address, then the register file read mux"
    rdq_iss in  {logic 300}  {rf_lq_full rf_sq_full}
        "queue state flops and their full compare"
    rdq_iss in  {flop}       {ldq_wb_*}
        "registered load response"
    rdq_iss in  {logic 1100} {rf_st_accept}
        "mreq_ready of the block and the store queue accept"
    rdq_iss in  {logic 400}  {rf_st_error}
        "store drop and lost word check of the register file, from its flops"
    rdq_iss in  {logic 1600} {pak_data_e8 pak_flags_e8}
        "E7 output flops, then the pack logic of E8"
    rdq_iss in  {flop}       {div_ec_valid div_ec_ok}
        "early-commit decision flops of the divide engine"
    rdq_iss in  {logic 300}  {eng_chk_e6}
        "check result flops of the engines, gathered at the top"
    rdq_iss in  {flop}       {add_chk_e8}
        "check result flop of the adder"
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
    rdq_iss out {logic 1050} {rf_wen0 rf_waddr0 rf_wdata0 rf_wpar0}
        "register file write decode of port 0"
    rdq_iss out {logic 600}  {rf_wen1 rf_waddr1}
        "register file write decode of port 1"
    rdq_iss out {logic 150}  {rf_wdata1 rf_wpar1}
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
    rdq_rf  in  {logic 1200} {rf_wpar0}
        "latest arrival that the issue unit's row of port 0 allows"
    rdq_rf  in  {logic 350}  {rf_wen1 rf_waddr1}
        "divide engine write-back select"
    rdq_rf  in  {logic 1750} {rf_wdata1}
        "E8 pack of the divide result, passed through the issue unit"
    rdq_rf  in  {logic 2100} {rf_wpar1}
        "latest arrival that the issue unit's row of port 1 allows"
    rdq_rf  in  {logic 950}  {iss_ld_* iss_st_alloc iss_st_addr iss_st_size iss_st_commit iss_st_data}
        "IS issue decision and commit of the issue unit"
    rdq_rf  in  {logic 1550} {iss_st_par}
        "latest arrival that the issue unit's row of the store queue allows"
    rdq_rf  in  {logic 750}  {iss_flush}
        "trap decision at the completion buffer head"
    rdq_rf  out {block}      {mreq_*}
        "memory interface of the block"
    rdq_rf  out {logic 200}  {rf_rdata*}
        "operand forwarding into the E1 flops"
    rdq_rf  out {logic 750}  {rf_rpar*}
        "arrival of 1500 ps assumed by the issue unit"
    rdq_rf  out {logic 850}  {rf_lq_full rf_sq_full}
        "IS issue decision"
    rdq_rf  out {logic 250}  {rf_st_accept}
        "report queue placeholder completion"
    rdq_rf  out {logic 1500} {rf_st_error}
        "deferred error into iss_flush, the wire on, then the multiplier drop logic"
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
    rdq_pak out {logic 650}  {pak_*}
        "arrival of 1600 ps assumed by the issue unit"

    rdq_bmul in {flop}       {rst_n iss_valid_e1 iss_opcode_e1 iss_format_e1 iss_opcode_e2 iss_format_e2 iss_rm_e2 iss_host_e2 unp*}
        "control line flops and E2 unpack flops"
    rdq_bmul in {logic 750}  {iss_flush}
        "trap decision at the completion buffer head"
    rdq_bmul out {logic 1650} {bmul_*_e4}
        "OR at the top, then the E4 compound adder first half"
    rdq_bmul out {logic 1950} {bmul_chk_e6}
        "arrival of 300 ps assumed by the issue unit for eng_chk_e6"

    rdq_dmul in {flop}       {rst_n iss_valid_e2 iss_opcode_e2 iss_format_e2 iss_rm_e2 iss_host_e2 unp*}
        "control line flops and E2 unpack flops"
    rdq_dmul in {logic 750}  {iss_flush}
        "trap decision at the completion buffer head"
    rdq_dmul out {logic 1650} {dmul_*_e4}
        "OR at the top, then the E4 compound adder first half"
    rdq_dmul out {logic 1950} {dmul_chk_e6}
        "arrival of 300 ps assumed by the issue unit for eng_chk_e6"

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
    rdq_div out {logic 1950} {div_chk_e6}
        "arrival of 300 ps assumed by the issue unit for eng_chk_e6"

    rdq_top in  {block}      {issue_* retire_ready trap_ack mreq_ready mrsp_*}
        "host and memory interfaces of the block"
    rdq_top out {block}      {issue_ready retire_* mreq_*}
        "host and memory interfaces of the block"
}

# Parts of rdq_iss, rdq_bmul, rdq_dmul and rdq_div, which are placed and
# routed apart.
# syn/part_budgets.tcl writes the rows of each unit from a synthesis of the
# unit that keeps its parts, so they are not edited by hand.
set iss_part_budgets {
    rdq_iss_cb   in  {logic 1070} {cb_alloc}                     "driven by port iss_obs_is_fire, u_is"
    rdq_iss_cb   in  {logic 790}  {cb_alloc_checked}             "driven by u_is"
    rdq_iss_cb   in  {logic 610}  {cb_alloc_div}                 "driven by u_dec"
    rdq_iss_cb   in  {logic 150}  {cb_alloc_dst}                 "driven by u_iq"
    rdq_iss_cb   in  {logic 600}  {cb_alloc_host_result}         "driven by u_dec"
    rdq_iss_cb   in  {logic 660}  {cb_alloc_ill}                 "driven by u_dec"
    rdq_iss_cb   in  {logic 620}  {cb_alloc_rdcr}                "driven by u_dec"
    rdq_iss_cb   in  {logic 620}  {cb_alloc_store}               "driven by u_dec"
    rdq_iss_cb   in  {logic 160}  {cb_alloc_tag}                 "driven by port iss_obs_is_tag[3], u_iq"
    rdq_iss_cb   in  {logic 610}  {cb_alloc_wrcr}                "driven by u_dec"
    rdq_iss_cb   in  {logic 600}  {cb_alloc_write_reg}           "driven by u_dec"
    rdq_iss_cb   in  {logic 560}  {cb_commit}                    "driven by u_cm"
    rdq_iss_cb   in  {logic 190}  {cb_div_arriving}              "driven by rdq_iss"
    rdq_iss_cb   in  {logic 130}  {cb_e1_index}                  "driven by u_ctl"
    rdq_iss_cb   in  {logic 130}  {cb_e1_psrc}                   "driven by u_is"
    rdq_iss_cb   in  {logic 150}  {cb_e1_write}                  "driven by port iss_valid_e2, u_ctl"
    rdq_iss_cb   in  {logic 120}  {cb_early_index}               "driven by u_div"
    rdq_iss_cb   in  {logic 250}  {cb_early_mark}                "driven by u_div"
    rdq_iss_cb   out {logic 1320} {cb_empty}                     "taken by u_is"
    rdq_iss_cb   in  {logic 850}  {cb_flush}                     "driven by port iss_flush, u_cm"
    rdq_iss_cb   out {logic 1200} {cb_full}                      "taken by u_is"
    rdq_iss_cb   out {logic 510}  {cb_head_chk}                  "taken by u_cm"
    rdq_iss_cb   out {logic 1150} {cb_head_data}                 "taken by u_cm"
    rdq_iss_cb   out {logic 1160} {cb_head_dst}                  "taken by u_cm, u_div, u_sb"
    rdq_iss_cb   out {logic 850}  {cb_head_early}                "taken by u_cm"
    rdq_iss_cb   out {logic 330}  {cb_head_error}                "taken by u_cm"
    rdq_iss_cb   out {logic 470}  {cb_head_flags}                "taken by rdq_iss, u_cm"
    rdq_iss_cb   out {logic 470}  {cb_head_host_result}          "taken by u_cm"
    rdq_iss_cb   out {logic 380}  {cb_head_ill}                  "taken by u_cm"
    rdq_iss_cb   out {logic 370}  {cb_head_load_error}           "taken by u_cm"
    rdq_iss_cb   out {logic 500}  {cb_head_onehot}               "taken by u_sb"
    rdq_iss_cb   out {logic 1100} {cb_head_par}                  "taken by port rf_wpar0[3], rdq_iss"
    rdq_iss_cb   out {logic 500}  {cb_head_psrc}                 "taken by u_cm"
    rdq_iss_cb   out {logic 530}  {cb_head_rdcr}                 "taken by u_cm"
    rdq_iss_cb   out {logic 880}  {cb_head_ready}                "taken by u_cm"
    rdq_iss_cb   out {logic 1740} {cb_head_ready_trap}           "taken by u_cm"
    rdq_iss_cb   out {logic 1160} {cb_head_ready_write}          "taken by u_cm"
    rdq_iss_cb   out {logic 790}  {cb_head_store}                "taken by u_cm, u_rq"
    rdq_iss_cb   out {logic 110}  {cb_head_tag}                  "taken by u_rq"
    rdq_iss_cb   out {logic 910}  {cb_head_trap}                 "taken by u_cm"
    rdq_iss_cb   out {logic 190}  {cb_head_wrcr}                 "taken by rdq_iss, u_is"
    rdq_iss_cb   out {logic 950}  {cb_load_tag}                  "taken by port iss_obs_lwb_tag[6]"
    rdq_iss_cb   in  {logic 230}  {cb_pipe_chk}                  "driven by rdq_iss"
    rdq_iss_cb   in  {logic 1760} {cb_pipe_data}                 "driven by port rf_wdata1[1], rdq_iss"
    rdq_iss_cb   in  {logic 1800} {cb_pipe_flags}                "driven by rdq_iss"
    rdq_iss_cb   in  {logic 130}  {cb_pipe_index}                "driven by u_ctl"
    rdq_iss_cb   in  {logic 2000} {cb_pipe_par}                  "driven by rdq_iss"
    rdq_iss_cb   out {logic 950}  {cb_pipe_tag}                  "taken by port iss_obs_wb_tag[4]"
    rdq_iss_cb   in  {logic 410}  {cb_pipe_wb}                   "driven by rdq_iss"
    rdq_iss_cb   in  {logic 170}  {cb_rdcr_hold}                 "driven by u_div"
    rdq_iss_cb   out {logic 70}   {cb_read_data0}                "taken by u_is"
    rdq_iss_cb   out {logic 70}   {cb_read_data1}                "taken by u_is"
    rdq_iss_cb   out {logic 70}   {cb_read_data2}                "taken by u_is"
    rdq_iss_cb   out {logic 1130} {cb_read_done0}                "taken by u_is"
    rdq_iss_cb   out {logic 1290} {cb_read_done1}                "taken by u_is"
    rdq_iss_cb   out {logic 1200} {cb_read_done2}                "taken by u_is"
    rdq_iss_cb   in  {logic 710}  {cb_read_index0}               "driven by u_sb"
    rdq_iss_cb   in  {logic 470}  {cb_read_index1}               "driven by u_sb"
    rdq_iss_cb   in  {logic 460}  {cb_read_index2}               "driven by u_sb"
    rdq_iss_cb   out {logic 80}   {cb_read_par0}                 "taken by u_is"
    rdq_iss_cb   out {logic 70}   {cb_read_par1}                 "taken by u_is"
    rdq_iss_cb   out {logic 80}   {cb_read_par2}                 "taken by u_is"
    rdq_iss_cb   out {logic 840}  {cb_tail}                      "taken by u_ctl, u_div, u_is, u_sb, u_slot"
    rdq_iss_cb   in  {logic 150}  {cb_trap_enables}              "driven by port iss_trap_enables[1], u_cr"
    rdq_iss_cb   in  {logic 150}  {ldq_wb_data}                  "driven by port ldq_wb_data[127]"
    rdq_iss_cb   in  {logic 150}  {ldq_wb_error}                 "driven by port ldq_wb_error"
    rdq_iss_cb   in  {logic 150}  {ldq_wb_index}                 "driven by port ldq_wb_index[3]"
    rdq_iss_cb   in  {logic 150}  {ldq_wb_par}                   "driven by port ldq_wb_par[3]"
    rdq_iss_cb   in  {logic 150}  {ldq_wb_valid}                 "driven by port ldq_wb_valid"
    rdq_iss_cb   in  {flop}       {rst_n}                        "reset synchronizer flop"
    rdq_iss_rq   out {logic 950}  {retire_cause}                 "taken by port retire_cause[2]"
    rdq_iss_rq   out {logic 950}  {retire_flags}                 "taken by port retire_flags[4]"
    rdq_iss_rq   out {logic 950}  {retire_host}                  "taken by port retire_host[62]"
    rdq_iss_rq   in  {logic 950}  {retire_ready}                 "driven by port retire_ready"
    rdq_iss_rq   out {logic 950}  {retire_tag}                   "taken by port retire_tag[6]"
    rdq_iss_rq   out {logic 950}  {retire_trap}                  "taken by port retire_trap"
    rdq_iss_rq   out {logic 950}  {retire_valid}                 "taken by port retire_valid"
    rdq_iss_rq   in  {logic 310}  {rq_fill}                      "driven by rdq_iss"
    rdq_iss_rq   in  {logic 230}  {rq_fill_chk}                  "driven by rdq_iss"
    rdq_iss_rq   in  {logic 1800} {rq_fill_flags}                "driven by rdq_iss"
    rdq_iss_rq   in  {logic 240}  {rq_fill_index}                "driven by u_div"
    rdq_iss_rq   out {logic 1720} {rq_full}                      "taken by u_cm"
    rdq_iss_rq   in  {logic 560}  {rq_push}                      "driven by u_cm"
    rdq_iss_rq   in  {logic 1060} {rq_push_cause}                "driven by u_cm"
    rdq_iss_rq   in  {logic 850}  {rq_push_flags}                "driven by u_cm"
    rdq_iss_rq   in  {logic 1090} {rq_push_host}                 "driven by u_cm"
    rdq_iss_rq   out {logic 100}  {rq_push_index}                "taken by u_div"
    rdq_iss_rq   in  {logic 900}  {rq_push_pending}              "driven by u_cm"
    rdq_iss_rq   in  {logic 710}  {rq_push_store}                "driven by u_cb"
    rdq_iss_rq   in  {logic 810}  {rq_push_tag}                  "driven by u_cb"
    rdq_iss_rq   in  {logic 690}  {rq_push_trap}                 "driven by u_cm"
    rdq_iss_rq   in  {logic 450}  {rq_store_error}               "driven by port rf_st_error"
    rdq_iss_rq   in  {logic 1150} {rq_store_fill}                "driven by port rf_st_accept"
    rdq_iss_rq   in  {flop}       {rst_n}                        "reset synchronizer flop"
    rdq_iss_ctl  in  {logic 600}  {ctl_arith}                    "driven by u_dec"
    rdq_iss_ctl  out {logic 320}  {ctl_arith_e8}                 "taken by rdq_iss"
    rdq_iss_ctl  in  {logic 350}  {ctl_chk_e6}                   "driven by port eng_chk_e6[7]"
    rdq_iss_ctl  out {logic 1930} {ctl_chk_e8}                   "taken by rdq_iss, u_cb, u_rq"
    rdq_iss_ctl  in  {logic 610}  {ctl_div}                      "driven by u_dec"
    rdq_iss_ctl  out {logic 2040} {ctl_div_e8}                   "taken by rdq_iss"
    rdq_iss_ctl  in  {logic 590}  {ctl_engine}                   "driven by u_dec"
    rdq_iss_ctl  in  {logic 850}  {ctl_flush}                    "driven by port iss_flush, u_cm"
    rdq_iss_ctl  in  {logic 120}  {ctl_format}                   "driven by u_iq"
    rdq_iss_ctl  out {logic 2000} {ctl_format_all}               "taken by port iss_format_e2[2]"
    rdq_iss_ctl  in  {logic 110}  {ctl_host_e1}                  "driven by port iss_host_e1[6], u_is"
    rdq_iss_ctl  out {logic 2000} {ctl_host_e2}                  "taken by port iss_host_e2[6]"
    rdq_iss_ctl  in  {logic 100}  {ctl_host_par_e1}              "driven by u_is"
    rdq_iss_ctl  in  {logic 300}  {ctl_index}                    "driven by u_cb"
    rdq_iss_ctl  out {logic 240}  {ctl_index_e2}                 "taken by u_cb"
    rdq_iss_ctl  out {logic 1410} {ctl_index_e8}                 "taken by u_cb, u_is"
    rdq_iss_ctl  in  {logic 1210} {ctl_inject}                   "driven by u_slot"
    rdq_iss_ctl  in  {logic 1100} {ctl_inject_div}               "driven by u_slot"
    rdq_iss_ctl  in  {logic 1100} {ctl_inject_format}            "driven by u_slot"
    rdq_iss_ctl  in  {logic 1100} {ctl_inject_index}             "driven by u_slot"
    rdq_iss_ctl  in  {logic 1100} {ctl_inject_opcode}            "driven by u_slot"
    rdq_iss_ctl  in  {logic 1100} {ctl_inject_rm}                "driven by u_slot"
    rdq_iss_ctl  in  {logic 1180} {ctl_issue}                    "driven by rdq_iss"
    rdq_iss_ctl  in  {logic 170}  {ctl_keep_div}                 "driven by u_div"
    rdq_iss_ctl  in  {logic 120}  {ctl_opcode}                   "driven by u_iq"
    rdq_iss_ctl  out {logic 2000} {ctl_opcode_all}               "taken by port iss_opcode_e2[5]"
    rdq_iss_ctl  in  {logic 120}  {ctl_par0_e1}                  "driven by u_is"
    rdq_iss_ctl  in  {logic 680}  {ctl_pass}                     "driven by u_dec"
    rdq_iss_ctl  out {logic 320}  {ctl_pass_data_e8}             "taken by rdq_iss"
    rdq_iss_ctl  out {logic 800}  {ctl_pass_e8}                  "taken by rdq_iss"
    rdq_iss_ctl  out {logic 380}  {ctl_pass_par_e8}              "taken by rdq_iss"
    rdq_iss_ctl  in  {logic 200}  {ctl_rm}                       "driven by u_dec"
    rdq_iss_ctl  out {logic 2000} {ctl_rm_all}                   "taken by port iss_rm_e2[2]"
    rdq_iss_ctl  in  {logic 140}  {ctl_src0_e1}                  "driven by port iss_src0_e1[92], u_is"
    rdq_iss_ctl  in  {logic 120}  {ctl_src1_e1}                  "driven by port iss_src1_e1[63], u_is"
    rdq_iss_ctl  out {logic 2040} {ctl_valid_all}                "taken by port iss_valid_e8, rdq_iss"
    rdq_iss_ctl  in  {flop}       {rst_n}                        "reset synchronizer flop"
    rdq_iss_sb   in  {flop}       {rst_n}                        "reset synchronizer flop"
    rdq_iss_sb   in  {logic 720}  {sb_clear}                     "driven by port rf_wen0, u_cm"
    rdq_iss_sb   in  {logic 280}  {sb_clear_head}                "driven by u_cb"
    rdq_iss_sb   in  {logic 350}  {sb_clear_reg}                 "driven by u_cb"
    rdq_iss_sb   in  {logic 670}  {sb_convert}                   "driven by u_cm"
    rdq_iss_sb   out {logic 1230} {sb_div0}                      "taken by u_is"
    rdq_iss_sb   out {logic 1380} {sb_div1}                      "taken by u_is"
    rdq_iss_sb   out {logic 1290} {sb_div2}                      "taken by u_is"
    rdq_iss_sb   in  {logic 310}  {sb_div_done}                  "driven by rdq_iss"
    rdq_iss_sb   in  {logic 850}  {sb_flush}                     "driven by port iss_flush, u_cm"
    rdq_iss_sb   out {logic 1160} {sb_pending0}                  "taken by u_is"
    rdq_iss_sb   out {logic 1270} {sb_pending1}                  "taken by u_is"
    rdq_iss_sb   out {logic 1200} {sb_pending2}                  "taken by u_is"
    rdq_iss_sb   out {logic 1310} {sb_producer0}                 "taken by u_cb, u_is"
    rdq_iss_sb   out {logic 1530} {sb_producer1}                 "taken by u_cb, u_is"
    rdq_iss_sb   out {logic 1470} {sb_producer2}                 "taken by u_cb, u_is"
    rdq_iss_sb   in  {logic 470}  {sb_query_reg0}                "driven by port rf_raddr0[4], u_is"
    rdq_iss_sb   in  {logic 120}  {sb_query_reg1}                "driven by port rf_raddr1[4], u_iq"
    rdq_iss_sb   in  {logic 120}  {sb_query_reg2}                "driven by port rf_raddr2[4], u_iq"
    rdq_iss_sb   in  {logic 940}  {sb_restore}                   "driven by rdq_iss"
    rdq_iss_sb   in  {logic 150}  {sb_restore_reg}               "driven by port rf_waddr1[2], u_div"
    rdq_iss_sb   in  {logic 1140} {sb_set}                       "driven by rdq_iss"
    rdq_iss_sb   in  {logic 300}  {sb_set_index}                 "driven by u_cb"
    rdq_iss_sb   in  {logic 150}  {sb_set_reg}                   "driven by u_iq"
    rdq_iss_iq   out {logic 1640} {iq_dst}                       "taken by u_cb, u_is, u_sb"
    rdq_iss_iq   in  {logic 850}  {iq_flush}                     "driven by port iss_flush, u_cm"
    rdq_iss_iq   out {logic 1870} {iq_format}                    "taken by u_ctl, u_dec, u_is, u_slot"
    rdq_iss_iq   in  {logic 990}  {iq_hold}                      "driven by u_cm"
    rdq_iss_iq   out {logic 1860} {iq_host}                      "taken by u_dec, u_is"
    rdq_iss_iq   out {logic 70}   {iq_host_par}                  "taken by u_is"
    rdq_iss_iq   out {logic 1900} {iq_opcode}                    "taken by u_ctl, u_dec, u_is, u_slot"
    rdq_iss_iq   in  {logic 1070} {iq_pop}                       "driven by port iss_obs_is_fire, u_is"
    rdq_iss_iq   out {logic 1850} {iq_rm}                        "taken by u_dec"
    rdq_iss_iq   out {logic 1610} {iq_src0}                      "taken by u_is"
    rdq_iss_iq   out {logic 1880} {iq_src1}                      "taken by port rf_raddr1[0], u_sb"
    rdq_iss_iq   out {logic 1820} {iq_src2}                      "taken by port rf_raddr2[0], u_sb"
    rdq_iss_iq   out {logic 950}  {iq_tag}                       "taken by port iss_obs_is_tag[0], u_cb, u_div"
    rdq_iss_iq   out {logic 1250} {iq_valid}                     "taken by u_is"
    rdq_iss_iq   in  {logic 950}  {issue_dst}                    "driven by port issue_dst[4]"
    rdq_iss_iq   in  {logic 950}  {issue_format}                 "driven by port issue_format[2]"
    rdq_iss_iq   in  {logic 950}  {issue_host}                   "driven by port issue_host[63]"
    rdq_iss_iq   in  {logic 950}  {issue_opcode}                 "driven by port issue_opcode[5]"
    rdq_iss_iq   out {logic 950}  {issue_ready}                  "taken by port issue_ready"
    rdq_iss_iq   in  {logic 950}  {issue_rm}                     "driven by port issue_rm[2]"
    rdq_iss_iq   in  {logic 950}  {issue_src0}                   "driven by port issue_src0[4]"
    rdq_iss_iq   in  {logic 950}  {issue_src1}                   "driven by port issue_src1[4]"
    rdq_iss_iq   in  {logic 950}  {issue_src2}                   "driven by port issue_src2[4]"
    rdq_iss_iq   in  {logic 950}  {issue_tag}                    "driven by port issue_tag[7]"
    rdq_iss_iq   in  {logic 950}  {issue_valid}                  "driven by port issue_valid"
    rdq_iss_iq   in  {flop}       {rst_n}                        "reset synchronizer flop"
    rdq_iss_is   in  {logic 220}  {cb_empty}                     "driven by u_cb"
    rdq_iss_is   in  {logic 210}  {cb_full}                      "driven by u_cb"
    rdq_iss_is   in  {logic 670}  {cb_head_wrcr}                 "driven by u_cb"
    rdq_iss_is   in  {logic 410}  {cb_pipe_wb}                   "driven by rdq_iss"
    rdq_iss_is   in  {logic 1140} {cb_read_data0}                "driven by u_cb"
    rdq_iss_is   in  {logic 1090} {cb_read_data1}                "driven by u_cb"
    rdq_iss_is   in  {logic 920}  {cb_read_data2}                "driven by u_cb"
    rdq_iss_is   in  {logic 890}  {cb_read_done0}                "driven by u_cb"
    rdq_iss_is   in  {logic 710}  {cb_read_done1}                "driven by u_cb"
    rdq_iss_is   in  {logic 730}  {cb_read_done2}                "driven by u_cb"
    rdq_iss_is   in  {logic 1110} {cb_read_par0}                 "driven by u_cb"
    rdq_iss_is   in  {logic 1020} {cb_read_par1}                 "driven by u_cb"
    rdq_iss_is   in  {logic 890}  {cb_read_par2}                 "driven by u_cb"
    rdq_iss_is   in  {logic 300}  {cb_tail}                      "driven by u_cb"
    rdq_iss_is   in  {logic 130}  {ctl_index_e8}                 "driven by u_ctl"
    rdq_iss_is   in  {logic 620}  {dec_bmul}                     "driven by u_dec"
    rdq_iss_is   in  {logic 610}  {dec_div}                      "driven by u_dec"
    rdq_iss_is   in  {logic 620}  {dec_dmul}                     "driven by u_dec"
    rdq_iss_is   in  {logic 390}  {dec_dst_as_src0}              "driven by u_dec"
    rdq_iss_is   in  {logic 590}  {dec_engine}                   "driven by u_dec"
    rdq_iss_is   in  {logic 590}  {dec_load}                     "driven by u_dec"
    rdq_iss_is   in  {logic 190}  {dec_msize}                    "driven by u_dec"
    rdq_iss_is   in  {logic 620}  {dec_store}                    "driven by u_dec"
    rdq_iss_is   in  {logic 660}  {dec_use_src0}                 "driven by u_dec"
    rdq_iss_is   in  {logic 590}  {dec_use_src1}                 "driven by u_dec"
    rdq_iss_is   in  {logic 590}  {dec_use_src2}                 "driven by u_dec"
    rdq_iss_is   in  {logic 610}  {dec_wrcr}                     "driven by u_dec"
    rdq_iss_is   in  {logic 150}  {iq_dst}                       "driven by u_iq"
    rdq_iss_is   in  {logic 120}  {iq_format}                    "driven by u_iq"
    rdq_iss_is   in  {logic 100}  {iq_host}                      "driven by u_iq"
    rdq_iss_is   in  {logic 90}   {iq_host_par}                  "driven by u_iq"
    rdq_iss_is   in  {logic 120}  {iq_opcode}                    "driven by u_iq"
    rdq_iss_is   in  {logic 90}   {iq_src0}                      "driven by u_iq"
    rdq_iss_is   in  {logic 140}  {iq_valid}                     "driven by u_iq"
    rdq_iss_is   out {logic 120}  {iss_check_is}                 "taken by u_cb"
    rdq_iss_is   in  {logic 560}  {iss_commit_cm}                "driven by u_cm"
    rdq_iss_is   in  {logic 1760} {iss_data_e8}                  "driven by port rf_wdata1[1], rdq_iss"
    rdq_iss_is   in  {logic 310}  {iss_div_early_e8}             "driven by rdq_iss"
    rdq_iss_is   out {logic 950}  {iss_fire_is}                  "taken by port iss_obs_is_fire, rdq_iss, u_cb, u_iq"
    rdq_iss_is   out {logic 1660} {iss_host_e1}                  "taken by port iss_host_e1[63], u_ctl"
    rdq_iss_is   out {logic 130}  {iss_host_par_e1}              "taken by u_ctl"
    rdq_iss_is   out {logic 760}  {iss_ld_addr}                  "taken by port iss_ld_addr[2]"
    rdq_iss_is   out {logic 750}  {iss_ld_alloc}                 "taken by port iss_ld_alloc"
    rdq_iss_is   out {logic 760}  {iss_ld_index}                 "taken by port iss_ld_index[2]"
    rdq_iss_is   out {logic 760}  {iss_ld_size}                  "taken by port iss_ld_size[0]"
    rdq_iss_is   out {logic 150}  {iss_par0_e1}                  "taken by u_ctl"
    rdq_iss_is   in  {logic 2000} {iss_par_e8}                   "driven by rdq_iss"
    rdq_iss_is   out {logic 100}  {iss_psrc_e2}                  "taken by u_cb"
    rdq_iss_is   out {logic 1550} {iss_reg0_is}                  "taken by port rf_raddr0[4], u_sb"
    rdq_iss_is   out {logic 1660} {iss_src0_e1}                  "taken by port iss_src0_e1[89], u_ctl"
    rdq_iss_is   out {logic 1660} {iss_src1_e1}                  "taken by port iss_src1_e1[126]"
    rdq_iss_is   out {logic 1660} {iss_src2_e1}                  "taken by port iss_src2_e1[97]"
    rdq_iss_is   out {logic 760}  {iss_st_addr}                  "taken by port iss_st_addr[2]"
    rdq_iss_is   out {logic 750}  {iss_st_alloc}                 "taken by port iss_st_alloc"
    rdq_iss_is   out {logic 760}  {iss_st_size}                  "taken by port iss_st_size[0]"
    rdq_iss_is   out {logic 950}  {iss_stall_struct_is}          "taken by port iss_obs_stall_struct"
    rdq_iss_is   in  {logic 110}  {iss_trap_pending_q}           "driven by u_cm"
    rdq_iss_is   in  {logic 850}  {iss_trap_take_cm}             "driven by port iss_flush, u_cm"
    rdq_iss_is   in  {logic 150}  {ldq_wb_data}                  "driven by port ldq_wb_data[127]"
    rdq_iss_is   in  {logic 150}  {ldq_wb_index}                 "driven by port ldq_wb_index[3]"
    rdq_iss_is   in  {logic 150}  {ldq_wb_par}                   "driven by port ldq_wb_par[3]"
    rdq_iss_is   in  {logic 150}  {ldq_wb_valid}                 "driven by port ldq_wb_valid"
    rdq_iss_is   in  {logic 350}  {rf_lq_full}                   "driven by port rf_lq_full"
    rdq_iss_is   in  {logic 1550} {rf_rdata0}                    "driven by port rf_rdata0[127]"
    rdq_iss_is   in  {logic 1550} {rf_rdata1}                    "driven by port rf_rdata1[127]"
    rdq_iss_is   in  {logic 1550} {rf_rdata2}                    "driven by port rf_rdata2[127]"
    rdq_iss_is   in  {logic 1550} {rf_rpar0}                     "driven by port rf_rpar0[3]"
    rdq_iss_is   in  {logic 1550} {rf_rpar1}                     "driven by port rf_rpar1[3]"
    rdq_iss_is   in  {logic 1550} {rf_rpar2}                     "driven by port rf_rpar2[3]"
    rdq_iss_is   in  {logic 350}  {rf_sq_full}                   "driven by port rf_sq_full"
    rdq_iss_is   in  {flop}       {rst_n}                        "reset synchronizer flop"
    rdq_iss_is   in  {logic 750}  {sb_div0}                      "driven by u_sb"
    rdq_iss_is   in  {logic 420}  {sb_div1}                      "driven by u_sb"
    rdq_iss_is   in  {logic 430}  {sb_div2}                      "driven by u_sb"
    rdq_iss_is   in  {logic 760}  {sb_pending0}                  "driven by u_sb"
    rdq_iss_is   in  {logic 420}  {sb_pending1}                  "driven by u_sb"
    rdq_iss_is   in  {logic 460}  {sb_pending2}                  "driven by u_sb"
    rdq_iss_is   in  {logic 710}  {sb_producer0}                 "driven by u_sb"
    rdq_iss_is   in  {logic 470}  {sb_producer1}                 "driven by u_sb"
    rdq_iss_is   in  {logic 460}  {sb_producer2}                 "driven by u_sb"
    rdq_iss_is   in  {logic 230}  {slot_bmul_busy}               "driven by u_slot"
    rdq_iss_is   in  {logic 270}  {slot_div_busy}                "driven by u_slot"
    rdq_iss_is   in  {logic 280}  {slot_dmul_busy}               "driven by u_slot"
    rdq_iss_is   in  {logic 670}  {slot_engine_busy}             "driven by u_slot"
    rdq_iss_is   in  {logic 270}  {slot_pipe_busy}               "driven by u_slot"
    rdq_iss_cm   in  {logic 690}  {cb_head_chk}                  "driven by u_cb"
    rdq_iss_cm   in  {logic 730}  {cb_head_data}                 "driven by u_cb"
    rdq_iss_cm   in  {logic 350}  {cb_head_dst}                  "driven by u_cb"
    rdq_iss_cm   in  {logic 390}  {cb_head_early}                "driven by u_cb"
    rdq_iss_cm   in  {logic 650}  {cb_head_error}                "driven by u_cb"
    rdq_iss_cm   in  {logic 580}  {cb_head_flags}                "driven by u_cb"
    rdq_iss_cm   in  {logic 690}  {cb_head_host_result}          "driven by u_cb"
    rdq_iss_cm   in  {logic 580}  {cb_head_ill}                  "driven by u_cb"
    rdq_iss_cm   in  {logic 560}  {cb_head_load_error}           "driven by u_cb"
    rdq_iss_cm   in  {logic 690}  {cb_head_psrc}                 "driven by u_cb"
    rdq_iss_cm   in  {logic 550}  {cb_head_rdcr}                 "driven by u_cb"
    rdq_iss_cm   in  {logic 420}  {cb_head_ready}                "driven by u_cb"
    rdq_iss_cm   in  {logic 570}  {cb_head_ready_trap}           "driven by u_cb"
    rdq_iss_cm   in  {logic 660}  {cb_head_ready_write}          "driven by u_cb"
    rdq_iss_cm   in  {logic 710}  {cb_head_store}                "driven by u_cb"
    rdq_iss_cm   in  {logic 650}  {cb_head_trap}                 "driven by u_cb"
    rdq_iss_cm   in  {logic 150}  {cr_enables}                   "driven by port iss_trap_enables[1], u_cr"
    rdq_iss_cm   in  {logic 110}  {cr_value}                     "driven by u_cr"
    rdq_iss_cm   out {logic 160}  {iss_cause_cm}                 "taken by u_rq"
    rdq_iss_cm   out {logic 720}  {iss_commit_cm}                "taken by u_cb, u_is, u_rq"
    rdq_iss_cm   in  {logic 490}  {iss_defer_cm}                 "driven by rdq_iss"
    rdq_iss_cm   out {logic 180}  {iss_early_cm}                 "taken by u_div, u_sb"
    rdq_iss_cm   out {logic 1450} {iss_flush_cm}                 "taken by port iss_flush, rdq_iss, u_cb, u_ctl, u_div, u_iq, u_is, u_sb, u_slot"
    rdq_iss_cm   out {logic 220}  {iss_host_cm}                  "taken by u_rq"
    rdq_iss_cm   out {logic 70}   {iss_iq_hold}                  "taken by u_iq"
    rdq_iss_cm   out {logic 380}  {iss_placeholder_cm}           "taken by u_rq"
    rdq_iss_cm   out {logic 130}  {iss_report_flags_cm}          "taken by u_rq"
    rdq_iss_cm   out {logic 180}  {iss_retire_cm}                "taken by rdq_iss"
    rdq_iss_cm   out {logic 750}  {iss_st_commit}                "taken by port iss_st_commit"
    rdq_iss_cm   out {logic 760}  {iss_st_data}                  "taken by port iss_st_data[95]"
    rdq_iss_cm   out {logic 180}  {iss_trap_cm}                  "taken by u_rq"
    rdq_iss_cm   out {logic 1230} {iss_trap_pending_q}           "taken by u_is"
    rdq_iss_cm   out {logic 1100} {rf_waddr0}                    "taken by port rf_waddr0[2], u_div"
    rdq_iss_cm   out {logic 1100} {rf_wdata0}                    "taken by port rf_wdata0[127]"
    rdq_iss_cm   out {logic 1100} {rf_wen0}                      "taken by port rf_wen0, u_div, u_sb"
    rdq_iss_cm   in  {logic 260}  {rq_full}                      "driven by u_rq"
    rdq_iss_cm   in  {flop}       {rst_n}                        "reset synchronizer flop"
    rdq_iss_cm   in  {logic 950}  {trap_ack}                     "driven by port trap_ack"
    rdq_iss_slot in  {flop}       {rst_n}                        "reset synchronizer flop"
    rdq_iss_slot in  {logic 620}  {slot_bmul}                    "driven by u_dec"
    rdq_iss_slot out {logic 1270} {slot_bmul_busy}               "taken by u_is"
    rdq_iss_slot in  {logic 610}  {slot_div}                     "driven by u_dec"
    rdq_iss_slot out {logic 1310} {slot_div_busy}                "taken by u_is"
    rdq_iss_slot in  {logic 620}  {slot_dmul}                    "driven by u_dec"
    rdq_iss_slot out {logic 1260} {slot_dmul_busy}               "taken by u_is"
    rdq_iss_slot out {logic 1190} {slot_engine_busy}             "taken by u_is"
    rdq_iss_slot in  {logic 850}  {slot_flush}                   "driven by port iss_flush, u_cm"
    rdq_iss_slot in  {logic 120}  {slot_format}                  "driven by u_iq"
    rdq_iss_slot in  {logic 300}  {slot_index}                   "driven by u_cb"
    rdq_iss_slot out {logic 220}  {slot_inject}                  "taken by u_ctl"
    rdq_iss_slot out {logic 140}  {slot_inject_div}              "taken by u_ctl"
    rdq_iss_slot out {logic 70}   {slot_inject_format}           "taken by u_ctl"
    rdq_iss_slot out {logic 70}   {slot_inject_index}            "taken by u_ctl"
    rdq_iss_slot out {logic 70}   {slot_inject_opcode}           "taken by u_ctl"
    rdq_iss_slot out {logic 70}   {slot_inject_rm}               "taken by u_ctl"
    rdq_iss_slot in  {logic 420}  {slot_k}                       "driven by u_dec"
    rdq_iss_slot in  {logic 170}  {slot_keep_div}                "driven by u_div"
    rdq_iss_slot in  {logic 120}  {slot_opcode}                  "driven by u_iq"
    rdq_iss_slot out {logic 1250} {slot_pipe_busy}               "taken by u_is"
    rdq_iss_slot in  {logic 1150} {slot_reserve}                 "driven by rdq_iss"
    rdq_iss_slot in  {logic 200}  {slot_rm}                      "driven by u_dec"
    rdq_iss_slot in  {logic 590}  {slot_xcv}                     "driven by u_dec"
    rdq_iss_div  out {logic 910}  {div_cancel}                   "taken by port iss_div_cancel"
    rdq_iss_div  in  {logic 350}  {div_commit_dst}               "driven by u_cb"
    rdq_iss_div  in  {logic 190}  {div_commit_report}            "driven by u_rq"
    rdq_iss_div  out {logic 660}  {div_dst}                      "taken by port rf_waddr1[3], u_sb"
    rdq_iss_div  out {logic 1980} {div_early}                    "taken by rdq_iss, u_cb, u_ctl, u_slot"
    rdq_iss_div  in  {logic 670}  {div_early_commit}             "driven by u_cm"
    rdq_iss_div  in  {logic 150}  {div_ec_ok}                    "driven by port div_ec_ok"
    rdq_iss_div  in  {logic 150}  {div_ec_valid}                 "driven by port div_ec_valid"
    rdq_iss_div  in  {logic 190}  {div_finish}                   "driven by rdq_iss"
    rdq_iss_div  out {logic 200}  {div_index}                    "taken by u_cb"
    rdq_iss_div  in  {logic 1160} {div_issue}                    "driven by rdq_iss"
    rdq_iss_div  in  {logic 300}  {div_issue_index}              "driven by u_cb"
    rdq_iss_div  in  {logic 160}  {div_issue_tag}                "driven by port iss_obs_is_tag[3], u_iq"
    rdq_iss_div  out {logic 190}  {div_mark}                     "taken by u_cb"
    rdq_iss_div  out {logic 410}  {div_owns_dst}                 "taken by rdq_iss"
    rdq_iss_div  in  {logic 410}  {div_port0_addr}               "driven by port rf_waddr0[4], u_cm"
    rdq_iss_div  in  {logic 720}  {div_port0_write}              "driven by port rf_wen0, u_cm"
    rdq_iss_div  out {logic 840}  {div_report}                   "taken by u_rq"
    rdq_iss_div  out {logic 950}  {div_tag}                      "taken by port iss_obs_dwb_tag[0]"
    rdq_iss_div  in  {logic 850}  {div_trap}                     "driven by port iss_flush, u_cm"
    rdq_iss_div  out {logic 660}  {div_write}                    "taken by port rf_wen1"
    rdq_iss_div  in  {flop}       {rst_n}                        "reset synchronizer flop"
    rdq_iss_dec  in  {logic 140}  {cr_rm}                        "driven by u_cr"
    rdq_iss_dec  out {logic 20}   {dec_arith}                    "taken by u_ctl"
    rdq_iss_dec  out {logic 1260} {dec_bmul}                     "taken by u_is, u_slot"
    rdq_iss_dec  out {logic 1250} {dec_div}                      "taken by rdq_iss, u_cb, u_ctl, u_is, u_slot"
    rdq_iss_dec  out {logic 1260} {dec_dmul}                     "taken by u_is, u_slot"
    rdq_iss_dec  out {logic 1630} {dec_dst_as_src0}              "taken by u_is"
    rdq_iss_dec  out {logic 1250} {dec_engine}                   "taken by rdq_iss, u_ctl, u_is"
    rdq_iss_dec  out {logic 1490} {dec_engine_k}                 "taken by u_slot"
    rdq_iss_dec  in  {logic 120}  {dec_format}                   "driven by u_iq"
    rdq_iss_dec  in  {logic 100}  {dec_host_low}                 "driven by u_iq"
    rdq_iss_dec  out {logic 70}   {dec_host_result}              "taken by u_cb"
    rdq_iss_dec  in  {logic 100}  {dec_host_rm}                  "driven by u_iq"
    rdq_iss_dec  out {logic 1260} {dec_load}                     "taken by rdq_iss, u_is"
    rdq_iss_dec  out {logic 790}  {dec_msize}                    "taken by u_is"
    rdq_iss_dec  in  {logic 120}  {dec_opcode}                   "driven by u_iq"
    rdq_iss_dec  out {logic 40}   {dec_pass}                     "taken by u_ctl"
    rdq_iss_dec  out {logic 100}  {dec_rdcr}                     "taken by u_cb"
    rdq_iss_dec  in  {logic 100}  {dec_rm}                       "driven by u_iq"
    rdq_iss_dec  out {logic 70}   {dec_rm_resolved}              "taken by u_ctl, u_slot"
    rdq_iss_dec  out {logic 1280} {dec_store}                    "taken by u_cb, u_is"
    rdq_iss_dec  out {logic 140}  {dec_trap_ill}                 "taken by rdq_iss, u_cb"
    rdq_iss_dec  out {logic 1210} {dec_use_src0}                 "taken by u_is"
    rdq_iss_dec  out {logic 1230} {dec_use_src1}                 "taken by u_is"
    rdq_iss_dec  out {logic 1180} {dec_use_src2}                 "taken by u_is"
    rdq_iss_dec  out {logic 1270} {dec_wrcr}                     "taken by u_cb, u_is"
    rdq_iss_dec  out {logic 280}  {dec_write_reg}                "taken by rdq_iss, u_cb"
    rdq_iss_dec  out {logic 90}   {dec_xcv}                      "taken by u_slot"
    rdq_iss_cr   out {logic 2040} {cr_enables}                   "taken by port iss_trap_enables[0], u_cb, u_cm"
    rdq_iss_cr   out {logic 110}  {cr_rm}                        "taken by u_dec"
    rdq_iss_cr   in  {logic 810}  {cr_sticky}                    "driven by rdq_iss"
    rdq_iss_cr   in  {logic 1870} {cr_sticky_flags}              "driven by rdq_iss"
    rdq_iss_cr   out {logic 360}  {cr_value}                     "taken by u_cm"
    rdq_iss_cr   in  {logic 830}  {cr_write}                     "driven by rdq_iss"
    rdq_iss_cr   in  {logic 730}  {cr_write_value}               "driven by u_cb"
    rdq_iss_cr   in  {flop}       {rst_n}                        "reset synchronizer flop"
}
set bmul_part_budgets {
    rdq_bmul_arr in  {logic 260}  {arr_acc_carry}                "driven by rdq_bmul"
    rdq_bmul_arr in  {logic 260}  {arr_acc_sum}                  "driven by rdq_bmul"
    rdq_bmul_arr out {logic 90}   {arr_low}                      "taken by rdq_bmul, u_fma, u_xcv"
    rdq_bmul_arr in  {logic 250}  {arr_low_cin}                  "driven by rdq_bmul"
    rdq_bmul_arr out {logic 420}  {arr_low_cout}                 "taken by rdq_bmul"
    rdq_bmul_arr in  {logic 350}  {arr_mcand}                    "driven by rdq_bmul"
    rdq_bmul_arr out {logic 700}  {arr_next_carry}               "taken by rdq_bmul"
    rdq_bmul_arr out {logic 700}  {arr_next_sum}                 "taken by rdq_bmul"
    rdq_bmul_arr in  {logic 340}  {arr_sel_neg}                  "driven by rdq_bmul"
    rdq_bmul_arr in  {logic 600}  {arr_sel_one}                  "driven by rdq_bmul"
    rdq_bmul_arr in  {logic 580}  {arr_sel_two}                  "driven by rdq_bmul"
    rdq_bmul_fma out {logic 2000} {fma_chk_e6}                   "taken by port bmul_chk_e6[1]"
    rdq_bmul_fma in  {logic 150}  {fma_class0_e2}                "driven by port unp0_class_e2[2]"
    rdq_bmul_fma in  {logic 150}  {fma_class1_e2}                "driven by port unp1_class_e2[2]"
    rdq_bmul_fma in  {logic 150}  {fma_class2_e2}                "driven by port unp2_class_e2[2]"
    rdq_bmul_fma out {logic 630}  {fma_done}                     "taken by rdq_bmul"
    rdq_bmul_fma out {logic 90}   {fma_exp}                      "taken by rdq_bmul"
    rdq_bmul_fma in  {logic 770}  {fma_load}                     "driven by rdq_bmul"
    rdq_bmul_fma in  {logic 150}  {fma_nexp0_e2}                 "driven by port unp0_nexp_e2[15]"
    rdq_bmul_fma in  {logic 150}  {fma_nexp1_e2}                 "driven by port unp1_nexp_e2[15]"
    rdq_bmul_fma in  {logic 150}  {fma_nexp2_e2}                 "driven by port unp2_nexp_e2[15]"
    rdq_bmul_fma in  {logic 150}  {fma_nsig2_e2}                 "driven by port unp2_nsig_e2[112]"
    rdq_bmul_fma in  {logic 90}   {fma_prod_r}                   "driven by rdq_bmul"
    rdq_bmul_fma in  {logic 2100} {fma_product}                  "driven by rdq_bmul"
    rdq_bmul_fma in  {logic 150}  {fma_rm_e2}                    "driven by port iss_rm_e2[2]"
    rdq_bmul_fma out {logic 200}  {fma_sign}                     "taken by rdq_bmul"
    rdq_bmul_fma in  {logic 150}  {fma_sign0_e2}                 "driven by port unp0_sign_e2"
    rdq_bmul_fma in  {logic 150}  {fma_sign1_e2}                 "driven by port unp1_sign_e2"
    rdq_bmul_fma in  {logic 150}  {fma_sign2_e2}                 "driven by port unp2_sign_e2"
    rdq_bmul_fma out {logic 180}  {fma_spec}                     "taken by rdq_bmul"
    rdq_bmul_fma out {logic 130}  {fma_spec_class}               "taken by rdq_bmul"
    rdq_bmul_fma out {logic 140}  {fma_spec_flags}               "taken by rdq_bmul"
    rdq_bmul_fma out {logic 180}  {fma_spec_sign}                "taken by rdq_bmul"
    rdq_bmul_fma in  {logic 910}  {fma_start_e2}                 "driven by rdq_bmul"
    rdq_bmul_fma out {logic 150}  {fma_sticky}                   "taken by rdq_bmul"
    rdq_bmul_fma out {logic 150}  {fma_win}                      "taken by rdq_bmul"
    rdq_bmul_fma in  {logic 800}  {iss_flush}                    "driven by port iss_flush"
    rdq_bmul_fma in  {flop}       {rst_n}                        "reset synchronizer flop"
    rdq_bmul_cvt out {logic 2040} {cvt_chk_e6}                   "taken by rdq_bmul"
    rdq_bmul_cvt in  {logic 150}  {cvt_class_e2}                 "driven by port unp0_class_e2[2]"
    rdq_bmul_cvt in  {logic 150}  {cvt_coef_e2}                  "driven by port unp0_coef_e2[135]"
    rdq_bmul_cvt in  {logic 690}  {cvt_done}                     "driven by rdq_bmul"
    rdq_bmul_cvt out {logic 60}   {cvt_exp}                      "taken by rdq_bmul"
    rdq_bmul_cvt in  {logic 150}  {cvt_exp_e2}                   "driven by port unp0_exp_e2[15]"
    rdq_bmul_cvt in  {logic 150}  {cvt_format_e2}                "driven by port iss_format_e2[2]"
    rdq_bmul_cvt in  {logic 150}  {cvt_host_e2}                  "driven by port iss_host_e2[63]"
    rdq_bmul_cvt in  {logic 150}  {cvt_opcode_e2}                "driven by port iss_opcode_e2[5]"
    rdq_bmul_cvt out {logic 150}  {cvt_sign}                     "taken by rdq_bmul"
    rdq_bmul_cvt in  {logic 150}  {cvt_sign_e2}                  "driven by port unp0_sign_e2"
    rdq_bmul_cvt out {logic 130}  {cvt_spec}                     "taken by rdq_bmul"
    rdq_bmul_cvt out {logic 80}   {cvt_spec_class}               "taken by rdq_bmul"
    rdq_bmul_cvt out {logic 70}   {cvt_spec_flags}               "taken by rdq_bmul"
    rdq_bmul_cvt out {logic 170}  {cvt_spec_sign}                "taken by rdq_bmul"
    rdq_bmul_cvt in  {logic 920}  {cvt_start_e2}                 "driven by rdq_bmul"
    rdq_bmul_cvt in  {logic 420}  {cvt_step}                     "driven by rdq_bmul"
    rdq_bmul_cvt out {logic 60}   {cvt_sticky}                   "taken by rdq_bmul"
    rdq_bmul_cvt out {logic 120}  {cvt_win}                      "taken by rdq_bmul"
    rdq_bmul_cvt in  {logic 800}  {iss_flush}                    "driven by port iss_flush"
    rdq_bmul_cvt in  {flop}       {rst_n}                        "reset synchronizer flop"
    rdq_bmul_xcv in  {logic 800}  {iss_flush}                    "driven by port iss_flush"
    rdq_bmul_xcv in  {flop}       {rst_n}                        "reset synchronizer flop"
    rdq_bmul_xcv in  {logic 2100} {xcv_arr_high}                 "driven by rdq_bmul"
    rdq_bmul_xcv in  {logic 1750} {xcv_arr_low}                  "driven by u_arr"
    rdq_bmul_xcv out {logic 2040} {xcv_chk_e6}                   "taken by rdq_bmul"
    rdq_bmul_xcv out {logic 1990} {xcv_chunk}                    "taken by rdq_bmul"
    rdq_bmul_xcv out {logic 1990} {xcv_chunk_prev}               "taken by rdq_bmul"
    rdq_bmul_xcv out {logic 100}  {xcv_cin}                      "taken by rdq_bmul"
    rdq_bmul_xcv in  {logic 150}  {xcv_class_e2}                 "driven by port unp0_class_e2[2]"
    rdq_bmul_xcv out {logic 280}  {xcv_clear}                    "taken by rdq_bmul"
    rdq_bmul_xcv in  {logic 150}  {xcv_coef_e2}                  "driven by port unp0_coef_e2[135]"
    rdq_bmul_xcv out {logic 540}  {xcv_done}                     "taken by rdq_bmul"
    rdq_bmul_xcv out {logic 140}  {xcv_exp}                      "taken by rdq_bmul"
    rdq_bmul_xcv in  {logic 150}  {xcv_exp_e2}                   "driven by port unp0_exp_e2[13]"
    rdq_bmul_xcv in  {logic 150}  {xcv_format_e2}                "driven by port iss_format_e2[2]"
    rdq_bmul_xcv out {logic 1970} {xcv_iter}                     "taken by rdq_bmul"
    rdq_bmul_xcv out {logic 70}   {xcv_mcand}                    "taken by rdq_bmul"
    rdq_bmul_xcv in  {logic 110}  {xcv_mcand_held}               "driven by rdq_bmul"
    rdq_bmul_xcv out {logic 320}  {xcv_mcand_load}               "taken by rdq_bmul"
    rdq_bmul_xcv in  {logic 150}  {xcv_nexp_e2}                  "driven by port unp0_nexp_e2[15]"
    rdq_bmul_xcv in  {logic 150}  {xcv_nsig_e2}                  "driven by port unp0_nsig_e2[112]"
    rdq_bmul_xcv in  {logic 150}  {xcv_opcode_e2}                "driven by port iss_opcode_e2[5]"
    rdq_bmul_xcv out {logic 210}  {xcv_sign}                     "taken by rdq_bmul"
    rdq_bmul_xcv in  {logic 150}  {xcv_sign_e2}                  "driven by port unp0_sign_e2"
    rdq_bmul_xcv out {logic 170}  {xcv_spec}                     "taken by rdq_bmul"
    rdq_bmul_xcv out {logic 80}   {xcv_spec_class}               "taken by rdq_bmul"
    rdq_bmul_xcv out {logic 140}  {xcv_spec_flags}               "taken by rdq_bmul"
    rdq_bmul_xcv out {logic 120}  {xcv_spec_sign}                "taken by rdq_bmul"
    rdq_bmul_xcv out {logic 190}  {xcv_sticky}                   "taken by rdq_bmul"
    rdq_bmul_xcv in  {logic 200}  {xcv_take_e2}                  "driven by rdq_bmul"
    rdq_bmul_xcv out {logic 150}  {xcv_win}                      "taken by rdq_bmul"
}
set dmul_part_budgets {
    rdq_dmul_fma  out {logic 600}  {fma_base}                     "taken by u_fold"
    rdq_dmul_fma  out {logic 110}  {fma_base_up}                  "taken by u_fold"
    rdq_dmul_fma  out {logic 440}  {fma_clamp}                    "taken by u_fold, u_res"
    rdq_dmul_fma  out {logic 360}  {fma_d128}                     "taken by rdq_dmul, u_fold"
    rdq_dmul_fma  out {logic 230}  {fma_floor}                    "taken by u_fold"
    rdq_dmul_fma  out {logic 260}  {fma_floor_pos}                "taken by u_fold"
    rdq_dmul_fma  out {logic 1810} {fma_mcand}                    "taken by rdq_dmul"
    rdq_dmul_fma  out {logic 1780} {fma_mplr}                     "taken by rdq_dmul"
    rdq_dmul_fma  out {logic 70}   {fma_pref}                     "taken by rdq_dmul"
    rdq_dmul_fma  out {logic 80}   {fma_prod_nz}                  "taken by u_fold, u_res"
    rdq_dmul_fma  out {logic 100}  {fma_sign_a}                   "taken by u_fold"
    rdq_dmul_fma  out {logic 100}  {fma_sign_p}                   "taken by u_fold"
    rdq_dmul_fma  out {logic 290}  {fma_spec}                     "taken by rdq_dmul"
    rdq_dmul_fma  out {logic 80}   {fma_spec_class}               "taken by rdq_dmul"
    rdq_dmul_fma  out {logic 80}   {fma_spec_flags}               "taken by rdq_dmul"
    rdq_dmul_fma  out {logic 60}   {fma_spec_pay}                 "taken by rdq_dmul"
    rdq_dmul_fma  out {logic 80}   {fma_spec_sign}                "taken by rdq_dmul"
    rdq_dmul_fma  in  {logic 1020} {fma_start_e2}                 "driven by rdq_dmul"
    rdq_dmul_fma  out {logic 940}  {fma_sub}                      "taken by u_fold, u_res"
    rdq_dmul_fma  out {logic 1830} {fma_ystar}                    "taken by u_fold, u_res"
    rdq_dmul_fma  out {logic 190}  {fma_zero_sign}                "taken by u_fold"
    rdq_dmul_fma  in  {logic 150}  {iss_format_e2}                "driven by port iss_format_e2[2]"
    rdq_dmul_fma  in  {logic 150}  {iss_rm_e2}                    "driven by port iss_rm_e2[2]"
    rdq_dmul_fma  in  {logic 150}  {unp0_class_e2}                "driven by port unp0_class_e2[2]"
    rdq_dmul_fma  in  {logic 150}  {unp0_coef_e2}                 "driven by port unp0_coef_e2[135]"
    rdq_dmul_fma  in  {logic 150}  {unp0_exp_e2}                  "driven by port unp0_exp_e2[15]"
    rdq_dmul_fma  in  {logic 150}  {unp0_lzc_e2}                  "driven by port unp0_lzc_e2[5]"
    rdq_dmul_fma  in  {logic 150}  {unp0_sign_e2}                 "driven by port unp0_sign_e2"
    rdq_dmul_fma  in  {logic 150}  {unp1_class_e2}                "driven by port unp1_class_e2[2]"
    rdq_dmul_fma  in  {logic 150}  {unp1_coef_e2}                 "driven by port unp1_coef_e2[135]"
    rdq_dmul_fma  in  {logic 150}  {unp1_exp_e2}                  "driven by port unp1_exp_e2[15]"
    rdq_dmul_fma  in  {logic 150}  {unp1_lzc_e2}                  "driven by port unp1_lzc_e2[5]"
    rdq_dmul_fma  in  {logic 150}  {unp1_sign_e2}                 "driven by port unp1_sign_e2"
    rdq_dmul_fma  in  {logic 150}  {unp2_class_e2}                "driven by port unp2_class_e2[2]"
    rdq_dmul_fma  in  {logic 150}  {unp2_coef_e2}                 "driven by port unp2_coef_e2[135]"
    rdq_dmul_fma  in  {logic 150}  {unp2_exp_e2}                  "driven by port unp2_exp_e2[15]"
    rdq_dmul_fma  in  {logic 150}  {unp2_lzc_e2}                  "driven by port unp2_lzc_e2[5]"
    rdq_dmul_fma  in  {logic 150}  {unp2_sign_e2}                 "driven by port unp2_sign_e2"
    rdq_dmul_mult in  {logic 330}  {mult_x}                       "driven by rdq_dmul"
    rdq_dmul_mult out {logic 640}  {mult_x1}                      "taken by rdq_dmul"
    rdq_dmul_mult out {logic 650}  {mult_x2}                      "taken by rdq_dmul"
    rdq_dmul_mult out {logic 590}  {mult_x4}                      "taken by rdq_dmul"
    rdq_dmul_mult out {logic 640}  {mult_x5}                      "taken by rdq_dmul"
    rdq_dmul_mult out {logic 580}  {mult_x8}                      "taken by rdq_dmul"
    rdq_dmul_sums in  {logic 120}  {sums_x1}                      "driven by rdq_dmul"
    rdq_dmul_sums in  {logic 130}  {sums_x2}                      "driven by rdq_dmul"
    rdq_dmul_sums out {logic 80}   {sums_x3}                      "taken by rdq_dmul"
    rdq_dmul_sums in  {logic 130}  {sums_x4}                      "driven by rdq_dmul"
    rdq_dmul_sums in  {logic 120}  {sums_x5}                      "driven by rdq_dmul"
    rdq_dmul_sums out {logic 80}   {sums_x6}                      "taken by rdq_dmul"
    rdq_dmul_sums out {logic 90}   {sums_x7}                      "taken by rdq_dmul"
    rdq_dmul_sums out {logic 80}   {sums_x9}                      "taken by rdq_dmul"
    rdq_dmul_win  in  {logic 160}  {win_acc_carry}                "driven by rdq_dmul"
    rdq_dmul_win  in  {logic 140}  {win_acc_sum}                  "driven by rdq_dmul"
    rdq_dmul_win  out {logic 280}  {win_adjust}                   "taken by rdq_dmul"
    rdq_dmul_win  out {logic 70}   {win_digits}                   "taken by rdq_dmul"
    rdq_dmul_win  in  {logic 90}   {win_fine}                     "driven by rdq_dmul"
    rdq_dmul_win  in  {logic 110}  {win_low}                      "driven by rdq_dmul"
    rdq_dmul_win  in  {logic 320}  {win_shift}                    "driven by rdq_dmul"
    rdq_dmul_win  out {logic 60}   {win_sticky}                   "taken by rdq_dmul"
    rdq_dmul_win  in  {logic 110}  {win_top}                      "driven by rdq_dmul"
    rdq_dmul_fold in  {logic 160}  {fold_acc_carry}               "driven by rdq_dmul"
    rdq_dmul_fold in  {logic 140}  {fold_acc_sum}                 "driven by rdq_dmul"
    rdq_dmul_fold in  {logic 110}  {fold_base}                    "driven by u_fma"
    rdq_dmul_fold in  {logic 90}   {fold_base_up}                 "driven by u_fma"
    rdq_dmul_fold in  {logic 100}  {fold_clamp}                   "driven by u_fma"
    rdq_dmul_fold in  {logic 410}  {fold_d128}                    "driven by u_fma"
    rdq_dmul_fold out {logic 70}   {fold_digits}                  "taken by rdq_dmul"
    rdq_dmul_fold out {logic 80}   {fold_exp}                     "taken by rdq_dmul"
    rdq_dmul_fold in  {logic 100}  {fold_floor}                   "driven by u_fma"
    rdq_dmul_fold in  {logic 120}  {fold_floor_pos}               "driven by u_fma"
    rdq_dmul_fold in  {logic 310}  {fold_load}                    "driven by rdq_dmul"
    rdq_dmul_fold in  {logic 110}  {fold_low}                     "driven by rdq_dmul"
    rdq_dmul_fold out {logic 70}   {fold_node_diff}               "taken by u_res"
    rdq_dmul_fold in  {logic 210}  {fold_prod_nz}                 "driven by u_fma"
    rdq_dmul_fold out {logic 130}  {fold_sign}                    "taken by rdq_dmul"
    rdq_dmul_fold in  {logic 130}  {fold_sign_a}                  "driven by u_fma"
    rdq_dmul_fold in  {logic 180}  {fold_sign_p}                  "driven by u_fma"
    rdq_dmul_fold out {logic 60}   {fold_sticky}                  "taken by rdq_dmul"
    rdq_dmul_fold in  {logic 440}  {fold_sub}                     "driven by u_fma"
    rdq_dmul_fold out {logic 1890} {fold_sum}                     "taken by u_res"
    rdq_dmul_fold out {logic 90}   {fold_sum_carry}               "taken by u_res"
    rdq_dmul_fold in  {logic 100}  {fold_ystar}                   "driven by u_fma"
    rdq_dmul_fold in  {logic 730}  {fold_zero_sign}               "driven by u_fma"
    rdq_dmul_res  in  {logic 800}  {iss_flush}                    "driven by port iss_flush"
    rdq_dmul_res  in  {logic 160}  {res_acc_carry}                "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 140}  {res_acc_sum}                  "driven by rdq_dmul"
    rdq_dmul_res  out {logic 2000} {res_chk_e6}                   "taken by port dmul_chk_e6[1]"
    rdq_dmul_res  in  {logic 100}  {res_clamp}                    "driven by u_fma"
    rdq_dmul_res  in  {logic 610}  {res_cout}                     "driven by u_fold"
    rdq_dmul_res  in  {logic 130}  {res_digit}                    "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 170}  {res_fma}                      "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 120}  {res_fold_out}                 "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 130}  {res_last}                     "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 260}  {res_last_run}                 "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 290}  {res_load}                     "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 110}  {res_low}                      "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 100}  {res_mag}                      "driven by u_fold"
    rdq_dmul_res  in  {logic 330}  {res_mcand}                    "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 320}  {res_mplr}                     "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 760}  {res_node_diff}                "driven by u_fold"
    rdq_dmul_res  in  {logic 210}  {res_prod_nz}                  "driven by u_fma"
    rdq_dmul_res  in  {logic 130}  {res_rest}                     "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 440}  {res_run}                      "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 440}  {res_sub}                      "driven by u_fma"
    rdq_dmul_res  in  {logic 210}  {res_take_y}                   "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 110}  {res_valid_e4}                 "driven by port dmul_valid_e4, rdq_dmul"
    rdq_dmul_res  in  {logic 120}  {res_x1}                       "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 130}  {res_x2}                       "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 110}  {res_x3}                       "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 130}  {res_x4}                       "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 120}  {res_x5}                       "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 110}  {res_x6}                       "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 100}  {res_x7}                       "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 100}  {res_x8}                       "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 110}  {res_x9}                       "driven by rdq_dmul"
    rdq_dmul_res  in  {logic 100}  {res_ystar}                    "driven by u_fma"
    rdq_dmul_res  in  {flop}       {rst_n}                        "reset synchronizer flop"
}
set div_part_budgets {
    rdq_div_ec in  {logic 250}  {cr_enables}                   "driven by port cr_enables[4]"
    rdq_div_ec out {logic 260}  {div_ec_ok}                    "taken by port div_ec_ok"
    rdq_div_ec out {logic 260}  {div_ec_valid}                 "taken by port div_ec_valid"
    rdq_div_ec in  {logic 750}  {iss_div_cancel}               "driven by port iss_div_cancel"
    rdq_div_ec in  {logic 150}  {iss_format_e2}                "driven by port iss_format_e2[2]"
    rdq_div_ec in  {logic 150}  {iss_opcode_e2}                "driven by port iss_opcode_e2[5]"
    rdq_div_ec in  {logic 150}  {iss_valid_e2}                 "driven by port iss_valid_e2"
    rdq_div_ec in  {flop}       {rst_n}                        "reset synchronizer flop"
    rdq_div_ec in  {logic 150}  {unp0_class_e2}                "driven by port unp0_class_e2[2]"
    rdq_div_ec in  {logic 150}  {unp0_exp_e2}                  "driven by port unp0_exp_e2[15]"
    rdq_div_ec in  {logic 150}  {unp0_lzc_e2}                  "driven by port unp0_lzc_e2[7]"
    rdq_div_ec in  {logic 150}  {unp0_nexp_e2}                 "driven by port unp0_nexp_e2[15]"
    rdq_div_ec in  {logic 150}  {unp0_sign_e2}                 "driven by port unp0_sign_e2"
    rdq_div_ec in  {logic 150}  {unp1_class_e2}                "driven by port unp1_class_e2[2]"
    rdq_div_ec in  {logic 150}  {unp1_exp_e2}                  "driven by port unp1_exp_e2[15]"
    rdq_div_ec in  {logic 150}  {unp1_lzc_e2}                  "driven by port unp1_lzc_e2[7]"
    rdq_div_ec in  {logic 150}  {unp1_nexp_e2}                 "driven by port unp1_nexp_e2[15]"
    rdq_ddiv   out {flop}       {ddiv_carry_e4}                "read by nothing in rdq_div"
    rdq_ddiv   out {logic 2000} {ddiv_chk_e6}                  "taken by port div_chk_e6[0]"
    rdq_ddiv   out {flop}       {ddiv_cin_e4}                  "read by nothing in rdq_div"
    rdq_ddiv   out {logic 1760} {ddiv_exp_e4}                  "taken by rdq_div"
    rdq_ddiv   out {logic 1760} {ddiv_pref_e4}                 "taken by rdq_div"
    rdq_ddiv   out {logic 1760} {ddiv_sign_e4}                 "taken by rdq_div"
    rdq_ddiv   out {logic 1760} {ddiv_spec_class_e4}           "taken by rdq_div"
    rdq_ddiv   out {logic 1760} {ddiv_spec_e4}                 "taken by rdq_div"
    rdq_ddiv   out {logic 1760} {ddiv_spec_flags_e4}           "taken by rdq_div"
    rdq_ddiv   out {logic 1760} {ddiv_spec_pay_e4}             "taken by rdq_div"
    rdq_ddiv   out {logic 1760} {ddiv_spec_sign_e4}            "taken by rdq_div"
    rdq_ddiv   out {logic 1760} {ddiv_sticky_e4}               "taken by rdq_div"
    rdq_ddiv   out {logic 1760} {ddiv_sum_e4}                  "taken by rdq_div"
    rdq_ddiv   out {logic 1940} {ddiv_valid_e4}                "taken by rdq_div"
    rdq_ddiv   in  {logic 750}  {iss_div_cancel}               "driven by port iss_div_cancel"
    rdq_ddiv   in  {logic 150}  {iss_format_e2}                "driven by port iss_format_e2[2]"
    rdq_ddiv   in  {logic 150}  {iss_opcode_e2}                "driven by port iss_opcode_e2[5]"
    rdq_ddiv   in  {flop}       {iss_rm_e2}                    "constant or undriven in rdq_div"
    rdq_ddiv   in  {logic 150}  {iss_valid_e2}                 "driven by port iss_valid_e2"
    rdq_ddiv   in  {flop}       {rst_n}                        "reset synchronizer flop"
    rdq_ddiv   in  {logic 150}  {unp0_class_e2}                "driven by port unp0_class_e2[2]"
    rdq_ddiv   in  {logic 150}  {unp0_coef_e2}                 "driven by port unp0_coef_e2[135]"
    rdq_ddiv   in  {logic 150}  {unp0_exp_e2}                  "driven by port unp0_exp_e2[15]"
    rdq_ddiv   in  {logic 150}  {unp0_lzc_e2}                  "driven by port unp0_lzc_e2[7]"
    rdq_ddiv   in  {logic 150}  {unp0_sign_e2}                 "driven by port unp0_sign_e2"
    rdq_ddiv   in  {logic 150}  {unp1_class_e2}                "driven by port unp1_class_e2[2]"
    rdq_ddiv   in  {logic 150}  {unp1_coef_e2}                 "driven by port unp1_coef_e2[135]"
    rdq_ddiv   in  {logic 150}  {unp1_exp_e2}                  "driven by port unp1_exp_e2[15]"
    rdq_ddiv   in  {logic 150}  {unp1_lzc_e2}                  "driven by port unp1_lzc_e2[7]"
    rdq_ddiv   in  {logic 150}  {unp1_sign_e2}                 "driven by port unp1_sign_e2"
    rdq_bdiv   out {flop}       {bdiv_carry_e4}                "read by nothing in rdq_div"
    rdq_bdiv   out {logic 2000} {bdiv_chk_e6}                  "taken by port div_chk_e6[1]"
    rdq_bdiv   out {flop}       {bdiv_cin_e4}                  "read by nothing in rdq_div"
    rdq_bdiv   out {logic 1760} {bdiv_exp_e4}                  "taken by rdq_div"
    rdq_bdiv   out {flop}       {bdiv_pref_e4}                 "read by nothing in rdq_div"
    rdq_bdiv   out {logic 1750} {bdiv_sign_e4}                 "taken by rdq_div"
    rdq_bdiv   out {logic 1750} {bdiv_spec_class_e4}           "taken by rdq_div"
    rdq_bdiv   out {logic 1750} {bdiv_spec_e4}                 "taken by rdq_div"
    rdq_bdiv   out {logic 1750} {bdiv_spec_flags_e4}           "taken by rdq_div"
    rdq_bdiv   out {flop}       {bdiv_spec_pay_e4}             "read by nothing in rdq_div"
    rdq_bdiv   out {logic 1750} {bdiv_spec_sign_e4}            "taken by rdq_div"
    rdq_bdiv   out {logic 1750} {bdiv_sticky_e4}               "taken by rdq_div"
    rdq_bdiv   out {logic 1760} {bdiv_sum_e4}                  "taken by rdq_div"
    rdq_bdiv   out {logic 1990} {bdiv_valid_e4}                "taken by rdq_div"
    rdq_bdiv   in  {logic 750}  {iss_div_cancel}               "driven by port iss_div_cancel"
    rdq_bdiv   in  {logic 150}  {iss_format_e2}                "driven by port iss_format_e2[2]"
    rdq_bdiv   in  {logic 150}  {iss_opcode_e2}                "driven by port iss_opcode_e2[5]"
    rdq_bdiv   in  {logic 150}  {iss_valid_e2}                 "driven by port iss_valid_e2"
    rdq_bdiv   in  {flop}       {rst_n}                        "reset synchronizer flop"
    rdq_bdiv   in  {logic 150}  {unp0_class_e2}                "driven by port unp0_class_e2[2]"
    rdq_bdiv   in  {logic 150}  {unp0_nexp_e2}                 "driven by port unp0_nexp_e2[15]"
    rdq_bdiv   in  {logic 150}  {unp0_nsig_e2}                 "driven by port unp0_nsig_e2[112]"
    rdq_bdiv   in  {logic 150}  {unp0_sign_e2}                 "driven by port unp0_sign_e2"
    rdq_bdiv   in  {logic 150}  {unp1_class_e2}                "driven by port unp1_class_e2[2]"
    rdq_bdiv   in  {logic 150}  {unp1_nexp_e2}                 "driven by port unp1_nexp_e2[15]"
    rdq_bdiv   in  {logic 150}  {unp1_nsig_e2}                 "driven by port unp1_nsig_e2[112]"
    rdq_bdiv   in  {logic 150}  {unp1_sign_e2}                 "driven by port unp1_sign_e2"
}
set port_budgets [concat $port_budgets $iss_part_budgets $bmul_part_budgets $dmul_part_budgets \
    $div_part_budgets]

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
        set_input_delay -max $delay_max -clock io_clk $ports
        set_input_delay -min $delay_min -clock io_clk $ports
    } else {
        set_output_delay -max $delay_max -clock io_clk $ports
        set_output_delay -min $delay_min -clock io_clk $ports
    }
    foreach port $ports {
        lappend budgeted [get_name $port]
    }
}

# Every port but the clock needs a budget. The reset of rdq_top is left
# without one, as in rdq_top.sdc, because it enters the two-flop
# synchronizer and its arrival is not timed.
set unbudgeted {clk}
if {$unit eq "rdq_top"} {
    lappend unbudgeted rst_n
}
foreach port [concat [all_inputs] [all_outputs]] {
    set name [get_name $port]
    if {[lsearch -exact $unbudgeted $name] < 0 && [lsearch -exact $budgeted $name] < 0} {
        error "port $name of $unit has no budget"
    }
}

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# Reset recovery and removal are not timed until the reset net is buffered
# in placement, where a hook of the layout takes this exception off. The
# reset of rdq_top stays untimed after that, as it has no input delay.
if {[llength [get_ports -quiet rst_n]] > 0} {
    set_false_path -from [get_ports rst_n]
}

set_load 2.0 [all_outputs]
