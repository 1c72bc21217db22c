// ============================================================================
// rdq.vlt : Verilator waivers for the shipped RTL
// ============================================================================
`verilator_config

// Shared localparams
// Every module includes rdq_defs.vh and uses only some of its names. The
// waiver matches the RDQ_ prefix, which only that file uses, because a waiver
// by file name did not take effect on the full design.
lint_off -rule UNUSEDPARAM -file "*" -match "*'RDQ_*'"

// Unit localparams
// The modules of a split unit share the unit's include file, and each uses
// only some of its names. The waiver needs -match, because a waiver by file
// name alone only covered the first module that included the file.
lint_off -rule UNUSEDPARAM -file "*rtl/include/rdq_add.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*rtl/include/rdq_aln.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*rtl/include/rdq_rnd.vh" -match "*"

// Biased exponent bit 15 in pack
// The stage bundles carry 16-bit exponents, and no packed format has more
// than 15 exponent bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdq_pak.v" -match "*rnd_exp_e8*"

// Host operand in the divide engine
// The engines share one start port list, and no divide reads the host
// operand.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdq_div.v" -match "*iss_host_e2*"

// Residue generator and residue product
// The reductions and the modular sums keep high bits that end at zero.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdq_res.v" -match "*'rem'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdq_res_mul.v" -match "*'res_bin_eac'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdq_res_mul.v" -match "*'res_dec_mod'*"

// Divider residue checks
// The checks compare residues modulo 9 or 15 and leave the modulo 3 output
// of the generator open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/rdq_*div_res.v" -match "*res_mod3*"

// Residue outputs of rdq_bmul_res
// Only the modulo 15 residue is read in the binary checks.
lint_off -rule PINCONNECTEMPTY -file "*rtl/rdq_bmul_res.v" -match "*'res_mod3'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/rdq_bmul_xres.v" -match "*'res_mod3'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/rdq_bmul_fres.v" -match "*'res_mod3'*"

// Residue outputs of the modulo 3 checks
// Only the modulo 3 residue is read where BCD and binary forms meet.
lint_off -rule PINCONNECTEMPTY -file "*rtl/rdq_bmul_cres.v" -match "*'res_out'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/rdq_bmul_cres.v" -match "*'res_mod3'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/rdq_bmul_xcres.v" -match "*'res_out'*"
