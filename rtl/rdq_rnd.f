// ============================================================================
// rdq_rnd.f : rounder unit and the cells it instantiates
// ============================================================================
+incdir+rtl/include
rtl/rdq_rnd.v
rtl/rdq_rnd_e6.v
rtl/rdq_rnd_e7.v
rtl/rdq_rnd_dec.v
rtl/rdq_rnd_inc.v
