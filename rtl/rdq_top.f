// ============================================================================
// rdq_top.f : shipped RTL of rdq_top
// ============================================================================
+incdir+rtl/include
rtl/rdq_top.v
rtl/rdq_rst_sync.v
rtl/rdq_res.v
rtl/rdq_res_mul.v
rtl/rdq_iss.v
rtl/rdq_iss_iq.v
rtl/rdq_iss_dec.v
rtl/rdq_iss_is.v
rtl/rdq_iss_sb.v
rtl/rdq_iss_slot.v
rtl/rdq_iss_div.v
rtl/rdq_iss_ctl.v
rtl/rdq_iss_cb.v
rtl/rdq_iss_cm.v
rtl/rdq_iss_cr.v
rtl/rdq_iss_rq.v
rtl/rdq_rf.v
rtl/rdq_rf_mem.v
rtl/rdq_rf_lq.v
rtl/rdq_rf_sq.v
rtl/rdq_unp.v
rtl/rdq_dpd_dec.v
rtl/rdq_lzc.v
rtl/rdq_aln.v
rtl/rdq_aln_e2.v
rtl/rdq_aln_e3.v
rtl/rdq_aln_spec.v
rtl/rdq_aln_shl.v
rtl/rdq_aln_shr.v
rtl/rdq_add.v
rtl/rdq_add_e4.v
rtl/rdq_add_e5.v
rtl/rdq_add_lza.v
rtl/rdq_pfx.v
rtl/rdq_add_res.v
rtl/rdq_rnd.v
rtl/rdq_rnd_e6.v
rtl/rdq_rnd_e7.v
rtl/rdq_rnd_dec.v
rtl/rdq_rnd_inc.v
rtl/rdq_pak.v
rtl/rdq_dpd_enc.v
rtl/rdq_bmul.v
rtl/rdq_bmul_arr.v
rtl/rdq_bmul_csa.v
rtl/rdq_bmul_fma.v
rtl/rdq_bmul_lza.v
rtl/rdq_bmul_fres.v
rtl/rdq_bmul_res.v
rtl/rdq_bmul_cvt.v
rtl/rdq_bmul_cres.v
rtl/rdq_bmul_xtab.v
rtl/rdq_bmul_xd2b.v
rtl/rdq_bmul_xb2d.v
rtl/rdq_bmul_xsm.v
rtl/rdq_bmul_xcv.v
rtl/rdq_bmul_xcv_prod.v
rtl/rdq_bmul_xcv_dec.v
rtl/rdq_bmul_xres.v
rtl/rdq_bmul_xcres.v
rtl/rdq_dmul.v
rtl/rdq_dmul_mult.v
rtl/rdq_dmul_sums.v
rtl/rdq_dmul_dbl.v
rtl/rdq_dmul_cpa.v
rtl/rdq_dmul_win.v
rtl/rdq_dmul_fma.v
rtl/rdq_dmul_fold.v
rtl/rdq_dmul_res.v
rtl/rdq_div.v
rtl/rdq_div_ec.v
rtl/rdq_ddiv.v
rtl/rdq_ddiv_iter.v
rtl/rdq_ddiv_mult.v
rtl/rdq_ddiv_cpa.v
rtl/rdq_ddiv_root.v
rtl/rdq_ddiv_res.v
rtl/rdq_bdiv.v
rtl/rdq_bdiv_step.v
rtl/rdq_bdiv_sel.v
rtl/rdq_bdiv_res.v
