// ============================================================================
// rdq_iss.f : RTL of the issue unit rdq_iss
// ============================================================================
+incdir+rtl/include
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
