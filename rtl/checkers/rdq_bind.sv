// ============================================================================
// rdq_bind.sv : binds the checkers to the design
// ============================================================================

bind rdq_iss rdq_iss_chk u_iss_chk (
    .clk(clk),
    .rst_n(rst_n),
    .issue_ready(issue_ready),
    .retire_valid(retire_valid),
    .retire_ready(retire_ready),
    .retire_fields({retire_tag, retire_flags, retire_trap, retire_cause, retire_host}),
    .iq_push(issue_valid && issue_ready),
    .iq_pop(iss_fire_is),
    .iq_count(u_iq.iq_count_q),
    .rq_push(iss_commit_cm),
    .rq_count(u_rq.rq_count_q),
    .trap_take(iss_trap_take_cm),
    .trap_pending(iss_trap_pending_q),
    .cb_alloc(iss_fire_is),
    .cb_commit(iss_commit_cm),
    .cb_pipe_wb(iss_valid_e8),
    .cb_pipe_index(ctl_index_e8),
    .cb_valid(u_cb.cb_valid),
    .cb_done(u_cb.cb_done),
    .cb_head(u_cb.cb_head_q),
    .cb_tail(u_cb.cb_tail_q),
    .cb_count(u_cb.cb_count_q),
    .cb_write_reg(u_cb.cb_write_reg_all),
    .cb_dst(u_cb.cb_dst_all),
    .sb_pending(u_sb.sb_pending),
    .sb_producers(u_sb.sb_producers),
    .slot_arrival(u_slot.slot_q[0]),
    .slot_pipe_busy(slot_pipe_busy),
    .pipe_issue(iss_fire_is && !dec_mul),
    .valid_e4(iss_valid_e4)
);

bind rdq_top rdq_top_chk u_top_chk (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .mreq_valid  (mreq_valid),
    .mreq_ready  (mreq_ready),
    .mreq_fields ({mreq_write, mreq_size, mreq_addr, mreq_tag, mreq_wdata}),
    .mul_valid_e4(mul_valid_e4),
    .iss_valid_e4(iss_valid_e4)
);
