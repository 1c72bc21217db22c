# ============================================================================
# unit.mk : pipeline chain testbench, unpack to pack
# ============================================================================
UNIT_TOP   := rdq_pipe_chain
UNIT_SRCS  := $(CURDIR)/dv/units/pipe/rdq_pipe_chain.v rtl/rdq_unp.v rtl/rdq_dpd_dec.v \
              rtl/rdq_lzc.v rtl/rdq_aln.v rtl/rdq_aln_e2.v rtl/rdq_aln_e3.v \
              rtl/rdq_aln_spec.v rtl/rdq_aln_shl.v rtl/rdq_aln_shr.v \
              rtl/rdq_add.v rtl/rdq_add_e4.v rtl/rdq_add_e5.v rtl/rdq_add_lza.v rtl/rdq_pfx.v rtl/rdq_add_res.v rtl/rdq_res.v \
              rtl/rdq_rnd.v rtl/rdq_rnd_e6.v rtl/rdq_rnd_e7.v rtl/rdq_rnd_dec.v rtl/rdq_rnd_inc.v \
              rtl/rdq_pak.v rtl/rdq_dpd_enc.v
UNIT_TESTS := test_pipe
