// ============================================================================
// rdq_rf.f : register file and memory queues
// ============================================================================
+incdir+rtl/include
rtl/rdq_rf.v
rtl/rdq_rf_mem.v
rtl/rdq_rf_lq.v
rtl/rdq_rf_sq.v
