// ============================================================================
// coverage_top.vlt : public nets of the top-level coverage build
// ============================================================================
`verilator_config

// Ports and observation nets
// These are the nets the top-level testbench reaches by handle. Used in
// place of --public-flat-rw (COV_PUBLIC in dv/coverage.mk), the list leaves
// every other net to Verilator's optimizations.
public_flat_rw -module "rdq_top" -var "clk"
public_flat_rw -module "rdq_top" -var "rst_n"
public_flat_rw -module "rdq_top" -var "issue_*"
public_flat_rw -module "rdq_top" -var "retire_*"
public_flat_rw -module "rdq_top" -var "trap_ack"
public_flat_rw -module "rdq_top" -var "mreq_*"
public_flat_rw -module "rdq_top" -var "mrsp_*"
public_flat_rd -module "rdq_top" -var "obs_*"
