// ============================================================================
// coverage_fault.vlt : injection targets of the fault coverage build
// ============================================================================
`verilator_config

// Check outputs and load write-back
public_flat_rw -module "rdq_top" -var "eng_chk_e6"
public_flat_rw -module "rdq_top" -var "add_chk_e8"
public_flat_rw -module "rdq_top" -var "bmul_chk_e6"
public_flat_rw -module "rdq_top" -var "dmul_chk_e6"
public_flat_rw -module "rdq_top" -var "div_chk_e6"
public_flat_rw -module "rdq_top" -var "ldq_wb_valid"
public_flat_rw -module "rdq_top" -var "ldq_wb_par"

// Issue unit
public_flat_rw -module "rdq_iss" -var "iss_obs_is_fire"
public_flat_rw -module "rdq_iss" -var "iss_obs_is_tag"
public_flat_rw -module "rdq_iss" -var "iss_obs_dwb_fire"
public_flat_rw -module "rdq_iss" -var "iss_flush"
public_flat_rw -module "rdq_iss" -var "rf_wen*"
public_flat_rw -module "rdq_iss" -var "rf_waddr*"
public_flat_rw -module "rdq_iss" -var "rf_wdata*"
public_flat_rw -module "rdq_iss" -var "rf_wpar*"
public_flat_rw -module "rdq_iss_is" -var "iss_src*_e1"
public_flat_rw -module "rdq_iss_is" -var "iss_par*_e1"
public_flat_rw -module "rdq_iss_cb" -var "cb_tail_q"
public_flat_rw -module "rdq_iss_cb" -var "data_q"
public_flat_rw -module "rdq_iss_cb" -var "par_q"
public_flat_rw -module "rdq_iss_cb" -var "par_mask_q"
public_flat_rw -module "rdq_iss_cb" -var "chk_mask_q"

// Register file and memory queues
public_flat_rw -module "rdq_rf" -var "value_q"
public_flat_rw -module "rdq_rf" -var "par_q"
public_flat_rw -module "rdq_rf_mem" -var "mreq_wdata"
public_flat_rw -module "rdq_rf_mem" -var "mreq_wpar"
public_flat_rw -module "rdq_rf_sq" -var "data_q"
public_flat_rw -module "rdq_rf_sq" -var "par_q"
public_flat_rw -module "rdq_rf_lq" -var "ldq_wb_data"
public_flat_rw -module "rdq_rf_lq" -var "ldq_wb_par"

// Datapath flops under residue check
public_flat_rw -module "rdq_add_e5" -var "add_h*_e6"
public_flat_rw -module "rdq_bmul" -var "bmul_acc_sum"
public_flat_rw -module "rdq_bmul_fma" -var "fma_f3_mag"
public_flat_rw -module "rdq_bmul_cvt" -var "cvt_bcd"
public_flat_rw -module "rdq_bmul_xd2b" -var "xd2b_value"
public_flat_rw -module "rdq_dmul" -var "dmul_x1"
public_flat_rw -module "rdq_dmul" -var "dmul_acc_sum"
public_flat_rw -module "rdq_dmul_fold" -var "fold_mag"
public_flat_rw -module "rdq_ddiv" -var "ddiv_norm0_e3"
public_flat_rw -module "rdq_ddiv" -var "ddiv_norm1_e3"
public_flat_rw -module "rdq_ddiv" -var "ddiv_quo_it"
public_flat_rw -module "rdq_ddiv" -var "ddiv_rem_neg_t2"
public_flat_rw -module "rdq_bdiv" -var "bdiv_d"
public_flat_rw -module "rdq_bdiv" -var "bdiv_q"
public_flat_rw -module "rdq_bdiv" -var "bdiv_ws"

// Forced flops and nets
// A force through VPI holds only a variable marked forceable. On any other
// it acts as a deposit, which the next evaluation of a net overwrites.
forceable -module "rdq_top" -var "eng_chk_e6"
forceable -module "rdq_top" -var "add_chk_e8"
forceable -module "rdq_top" -var "bmul_chk_e6"
forceable -module "rdq_top" -var "dmul_chk_e6"
forceable -module "rdq_top" -var "div_chk_e6"
forceable -module "rdq_top" -var "ldq_wb_par"
forceable -module "rdq_iss_cb" -var "par_q"
forceable -module "rdq_iss_cb" -var "par_mask_q"
forceable -module "rdq_iss_cb" -var "chk_mask_q"
