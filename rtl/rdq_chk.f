// ============================================================================
// rdq_chk.f : bound checkers of rdq_top
// ============================================================================
rtl/checkers/rdq_iss_chk.sv
rtl/checkers/rdq_iss_eng_chk.sv
rtl/checkers/rdq_top_chk.sv
rtl/checkers/rdq_rf_chk.sv
rtl/checkers/rdq_bdiv_chk.sv
rtl/checkers/rdq_ddiv_chk.sv
rtl/checkers/rdq_aln_chk.sv
rtl/checkers/rdq_add_chk.sv
rtl/checkers/rdq_rnd_chk.sv
rtl/checkers/rdq_bmul_chk.sv
rtl/checkers/rdq_dmul_chk.sv
rtl/checkers/rdq_cov_chk.sv
rtl/checkers/rdq_bind.sv
