// ============================================================================
// rdq_cov_chk.sv : functional cover points of the test plan
// ============================================================================

// Class bins of one operand
`define RDQ_COV_CLASS_BINS \
    bins zero = {RDQ_CL_ZERO}; \
    bins subnormal = {RDQ_CL_SUB}; \
    bins normal = {RDQ_CL_NORM}; \
    bins infinity = {RDQ_CL_INF}; \
    bins qnan = {RDQ_CL_QNAN}; \
    bins snan = {RDQ_CL_SNAN};

// One binary source: its class
`define RDQ_COV_BIN_SOURCE(name, hit, opcode, source) \
    cp_``name: coverpoint cls``source iff (hit && opcode_e2 == opcode) { \
      `RDQ_COV_CLASS_BINS \
    }

// One decimal source: its class, and the lowest non-canonical declet of a
// finite operand
`define RDQ_COV_DEC_SOURCE(name, hit, opcode, source, count) \
    cp_``name: coverpoint cls``source iff (hit && opcode_e2 == opcode) { \
      `RDQ_COV_CLASS_BINS \
    } \
    cp_``name``_nc: coverpoint nc_pos``source \
        iff (hit && opcode_e2 == opcode && nc_any``source && finite``source) { \
      bins declet[] = {[0 : count - 1]}; \
    }

// Formats of one opcode at the issue port
`define RDQ_COV_FORMATS(name, opcode, formats) \
    cp_``name: coverpoint issue_format iff (accept && issue_opcode == opcode) { \
      formats \
    }

`define RDQ_COV_ARITH bins d64 = {RDQ_FMT_D64}; bins d128 = {RDQ_FMT_D128}; bins b128 = {RDQ_FMT_B128};
`define RDQ_COV_DEC bins d64 = {RDQ_FMT_D64}; bins d128 = {RDQ_FMT_D128};
`define RDQ_COV_WIDE bins d32 = {RDQ_FMT_D32}; bins d64 = {RDQ_FMT_D64}; bins b64 = {RDQ_FMT_B64};
`define RDQ_COV_MEM \
    bins d32 = {RDQ_FMT_D32}; bins d64 = {RDQ_FMT_D64}; bins d128 = {RDQ_FMT_D128}; \
    bins b64 = {RDQ_FMT_B64}; bins b128 = {RDQ_FMT_B128};
`define RDQ_COV_ANY bins code[] = {[0 : 7]};
`define RDQ_COV_BIN_SRC \
    bins b64 = {RDQ_FMT_B64}; bins b128 = {RDQ_FMT_B128}; \
    bins illegal = {RDQ_FMT_D32, RDQ_FMT_D64, RDQ_FMT_D128, [5 : 7]};
`define RDQ_COV_DEC_SRC \
    bins d32 = {RDQ_FMT_D32}; bins d64 = {RDQ_FMT_D64}; bins d128 = {RDQ_FMT_D128}; \
    bins illegal = {RDQ_FMT_B64, RDQ_FMT_B128, [5 : 7]};

// Rounding attributes of one opcode and format at the issue port
`define RDQ_COV_ATTRS(name, opcode, format) \
    cp_``name: coverpoint issue_rm iff (accept && issue_opcode == opcode && issue_format == format) { \
      bins rne = {RDQ_RM_RNE}; bins rtz = {RDQ_RM_RTZ}; bins rup = {RDQ_RM_RUP}; \
      bins rdn = {RDQ_RM_RDN}; bins rna = {RDQ_RM_RNA}; bins dyn = {RDQ_RM_DYN}; \
    }

// Rounding outcome of one attribute
`define RDQ_COV_ROUND(name, hit, mode) \
    cp_``name: coverpoint round_dir iff (hit && rm_e8 == mode) { \
      bins exact = {DIR_EXACT}; \
      bins up = {DIR_UP}; \
      bins down = {DIR_DOWN}; \
    }

// A single condition
`define RDQ_COV_HIT(name, condition) \
    cp_``name: coverpoint (condition) { \
      bins hit = {1'b1}; \
    }

module rdq_cov_chk (
    clk,
    rst_n,
    raw_rst_n,
    issue_valid,
    issue_ready,
    issue_opcode,
    issue_format,
    retire_valid,
    retire_ready,
    retire_trap,
    retire_cause,
    retire_host,
    mreq_valid,
    mreq_ready,
    mreq_write,
    mreq_tag,
    mrsp_valid,
    mrsp_tag,
    valid_e1,
    valid_e2,
    valid_e3,
    valid_e4,
    valid_e5,
    valid_e6,
    valid_e7,
    valid_e8,
    opcode_e1,
    opcode_e2,
    opcode_e4,
    opcode_e6,
    opcode_e8,
    format_e1,
    format_e2,
    format_e6,
    format_e8,
    rm_e8,
    src0_e1,
    src1_e1,
    unp0_class_e2,
    unp1_class_e2,
    unp2_class_e2,
    unp0_sign_e2,
    unp1_sign_e2,
    unp0_exp_e2,
    unp1_exp_e2,
    unp0_lzc_e2,
    unp1_lzc_e2,
    aln_x_e4,
    aln_y_e4,
    aln_sticky_e4,
    aln_sub_e4,
    aln_sign_e4,
    aln_exp_e4,
    aln_spec_e4,
    mul_valid_e4,
    add_sub_e6,
    add_cout_e6,
    add_cout1_e6,
    add_cin_e6,
    add_near_e6,
    add_spec_e6,
    add_pref_e6,
    rnd_sign_e8,
    rnd_class_e8,
    rnd_coef_e8,
    rnd_exp_e8,
    rnd_flags_e8,
    pak_data_e8,
    obs_is_fire,
    obs_dwb_fire,
    flush,
    trap_enables,
    div_ec_valid,
    div_ec_ok,
    ec_can_e2,
    lq_full,
    sq_full,
    ld_alloc,
    sq_overlap,
    bmul_busy,
    dmul_busy,
    ddiv_busy,
    bdiv_busy,
    is_mul,
    is_xcv,
    stall_struct,
    mul_busy,
    cb_tail,
    cb_head,
    cb_full,
    div_error,
    store_error,
    trap_pending,
    xcv_done,
    xcv_run_zeros,
    xcv_run_ones,
    xcv_clamp
);

  `include "rdq_defs.vh"

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer NUM_W = 272;
  localparam integer SHIFT_LIMIT = 60;
  localparam integer CB_REPORT_TOTAL = RDQ_CB_DEPTH + RDQ_RQ_DEPTH;
  localparam integer COUNT_W = 16;
  localparam integer AGE_W = 8;
  localparam integer FIFO_DEPTH = 4;

  localparam [1:0] DIR_EXACT = 2'd0;
  localparam [1:0] DIR_UP = 2'd1;
  localparam [1:0] DIR_DOWN = 2'd2;
  localparam [1:0] DIR_NONE = 2'd3;

  localparam [1:0] EC_TAKEN = 2'd1;
  localparam [1:0] EC_REFUSED = 2'd2;
  localparam [1:0] EC_OTHER = 2'd3;

  localparam [1:0] SEL_H0 = 2'd0;
  localparam [1:0] SEL_H1 = 2'd1;
  localparam [1:0] SEL_HC = 2'd2;

  localparam [1:0] GAP_BELOW = 2'd0;
  localparam [1:0] GAP_EQUAL = 2'd1;
  localparam [1:0] GAP_ABOVE = 2'd2;
  localparam [1:0] GAP_BEYOND = 2'd3;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic raw_rst_n;

  input logic issue_valid;
  input logic issue_ready;
  input logic [RDQ_OPC_W-1:0] issue_opcode;
  input logic [RDQ_FMT_W-1:0] issue_format;
  input logic retire_valid;
  input logic retire_ready;
  input logic retire_trap;
  input logic [RDQ_CAUSE_W-1:0] retire_cause;
  input logic [RDQ_HOST_W-1:0] retire_host;
  input logic mreq_valid;
  input logic mreq_ready;
  input logic mreq_write;
  input logic [RDQ_MTAG_W-1:0] mreq_tag;
  input logic mrsp_valid;
  input logic [RDQ_MTAG_W-1:0] mrsp_tag;

  input logic valid_e1;
  input logic valid_e2;
  input logic valid_e3;
  input logic valid_e4;
  input logic valid_e5;
  input logic valid_e6;
  input logic valid_e7;
  input logic valid_e8;
  input logic [RDQ_OPC_W-1:0] opcode_e1;
  input logic [RDQ_OPC_W-1:0] opcode_e2;
  input logic [RDQ_OPC_W-1:0] opcode_e4;
  input logic [RDQ_OPC_W-1:0] opcode_e6;
  input logic [RDQ_OPC_W-1:0] opcode_e8;
  input logic [RDQ_FMT_W-1:0] format_e1;
  input logic [RDQ_FMT_W-1:0] format_e2;
  input logic [RDQ_FMT_W-1:0] format_e6;
  input logic [RDQ_FMT_W-1:0] format_e8;
  input logic [RDQ_RM_W-1:0] rm_e8;
  input logic [RDQ_DATA_W-1:0] src0_e1;
  input logic [RDQ_DATA_W-1:0] src1_e1;

  input logic [2:0] unp0_class_e2;
  input logic [2:0] unp1_class_e2;
  input logic [2:0] unp2_class_e2;
  input logic unp0_sign_e2;
  input logic unp1_sign_e2;
  input logic [RDQ_EXP_W-1:0] unp0_exp_e2;
  input logic [RDQ_EXP_W-1:0] unp1_exp_e2;
  input logic [RDQ_LZC_W-1:0] unp0_lzc_e2;
  input logic [RDQ_LZC_W-1:0] unp1_lzc_e2;

  input logic [RDQ_WIN_W-1:0] aln_x_e4;
  input logic [RDQ_WIN_W-1:0] aln_y_e4;
  input logic aln_sticky_e4;
  input logic aln_sub_e4;
  input logic aln_sign_e4;
  input logic [RDQ_EXP_W-1:0] aln_exp_e4;
  input logic aln_spec_e4;
  input logic mul_valid_e4;

  input logic add_sub_e6;
  input logic add_cout_e6;
  input logic add_cout1_e6;
  input logic add_cin_e6;
  input logic add_near_e6;
  input logic add_spec_e6;
  input logic [RDQ_EXP_W-1:0] add_pref_e6;

  input logic rnd_sign_e8;
  input logic [2:0] rnd_class_e8;
  input logic [RDQ_COEF_W-1:0] rnd_coef_e8;
  input logic [RDQ_EXP_W-1:0] rnd_exp_e8;
  input logic [RDQ_FLAG_W-1:0] rnd_flags_e8;
  input logic [RDQ_DATA_W-2:0] pak_data_e8;

  input logic obs_is_fire;
  input logic obs_dwb_fire;
  input logic flush;
  input logic [RDQ_FLAG_W-1:0] trap_enables;
  input logic div_ec_valid;
  input logic div_ec_ok;
  input logic [RDQ_FLAG_W-1:0] ec_can_e2;
  input logic lq_full;
  input logic sq_full;
  input logic ld_alloc;
  input logic [RDQ_SQ_DEPTH-1:0] sq_overlap;
  input logic bmul_busy;
  input logic dmul_busy;
  input logic ddiv_busy;
  input logic bdiv_busy;

  // Issue stage and completion buffer
  input logic is_mul;
  input logic is_xcv;
  input logic stall_struct;
  input logic mul_busy;
  input logic [RDQ_CB_IDX_W-1:0] cb_tail;
  input logic [RDQ_CB_IDX_W-1:0] cb_head;
  input logic cb_full;

  // Deferred errors and the outstanding trap
  input logic div_error;
  input logic store_error;
  input logic trap_pending;

  // Radix conversion datapath, valid with xcv_done
  input logic xcv_done;
  input logic xcv_run_zeros;
  input logic xcv_run_ones;
  input logic xcv_clamp;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // BCD digits to an integer
  function automatic logic [NUM_W-1:0] bcd_value(input logic [RDQ_WIN_W-1:0] bcd);
    logic [NUM_W-1:0] value;
    value = '0;
    for (int digit = RDQ_WIN_DIG - 1; digit >= 0; digit--) begin
      value = (value << 3) + (value << 1) + NUM_W'(bcd[4*digit+:4]);
    end
    return value;
  endfunction

  function automatic logic [NUM_W-1:0] power_up(input logic [NUM_W-1:0] value, input int count,
                                                input logic decimal);
    logic [NUM_W-1:0] result;
    result = value;
    for (int step = 0; step < SHIFT_LIMIT; step++) begin
      if (step < count) result = decimal ? (result << 3) + (result << 1) : result << 1;
    end
    return result;
  endfunction

  // Lowest non-canonical declet of a decimal word in its format
  function automatic logic [4:0] declet_scan(input logic [RDQ_DATA_W-1:0] data,
                                             input logic [RDQ_FMT_W-1:0] format);
    int count;
    logic [4:0] found;
    count = (format == RDQ_FMT_D32) ? 2 : (format == RDQ_FMT_D64) ? 5 : 11;
    found = 5'h1f;
    for (int index = 10; index >= 0; index--) begin
      if (index < count && data[10*index+1+:3] == 3'b111 && data[10*index+5+:2] == 2'b11 &&
          data[10*index+8+:2] != 2'b00)
        found = 5'(index);
    end
    return found;
  endfunction

  // ==========================================================================
  // Issue port
  // ==========================================================================
  wire accept = rst_n && issue_valid && issue_ready;

  covergroup cg_issue @(posedge clk);
    `RDQ_COV_FORMATS(add, RDQ_OP_ADD, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(sub, RDQ_OP_SUB, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(cmpq, RDQ_OP_CMPQ, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(cmps, RDQ_OP_CMPS, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(min, RDQ_OP_MIN, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(max, RDQ_OP_MAX, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(quant, RDQ_OP_QUANT, `RDQ_COV_DEC)
    `RDQ_COV_FORMATS(sameq, RDQ_OP_SAMEQ, `RDQ_COV_DEC)
    `RDQ_COV_FORMATS(rint, RDQ_OP_RINT, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(rintx, RDQ_OP_RINTX, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(scaleb, RDQ_OP_SCALEB, `RDQ_COV_DEC)
    `RDQ_COV_FORMATS(logb, RDQ_OP_LOGB, `RDQ_COV_DEC)
    `RDQ_COV_FORMATS(class, RDQ_OP_CLASS, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(neg, RDQ_OP_NEG, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(abs, RDQ_OP_ABS, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(cpsgn, RDQ_OP_CPSGN, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(mul, RDQ_OP_MUL, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(fma, RDQ_OP_FMA, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(div, RDQ_OP_DIV, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(sqrt, RDQ_OP_SQRT, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(cvtw, RDQ_OP_CVTW, `RDQ_COV_WIDE)
    `RDQ_COV_FORMATS(cvtn, RDQ_OP_CVTN, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(cvtsf, RDQ_OP_CVTSF, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(cvtuf, RDQ_OP_CVTUF, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(cvtfs, RDQ_OP_CVTFS, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(cvtfu, RDQ_OP_CVTFU, `RDQ_COV_ARITH)
    `RDQ_COV_FORMATS(mvhl, RDQ_OP_MVHL, `RDQ_COV_ANY)
    `RDQ_COV_FORMATS(mvhh, RDQ_OP_MVHH, `RDQ_COV_ANY)
    `RDQ_COV_FORMATS(mvrl, RDQ_OP_MVRL, `RDQ_COV_ANY)
    `RDQ_COV_FORMATS(mvrh, RDQ_OP_MVRH, `RDQ_COV_ANY)
    `RDQ_COV_FORMATS(ld, RDQ_OP_LD, `RDQ_COV_MEM)
    `RDQ_COV_FORMATS(st, RDQ_OP_ST, `RDQ_COV_MEM)
    `RDQ_COV_FORMATS(rdcr, RDQ_OP_RDCR, `RDQ_COV_ANY)
    `RDQ_COV_FORMATS(wrcr, RDQ_OP_WRCR, `RDQ_COV_ANY)
    `RDQ_COV_FORMATS(cvtd32, RDQ_OP_CVTD32, `RDQ_COV_BIN_SRC)
    `RDQ_COV_FORMATS(cvtd64, RDQ_OP_CVTD64, `RDQ_COV_BIN_SRC)
    `RDQ_COV_FORMATS(cvtd128, RDQ_OP_CVTD128, `RDQ_COV_BIN_SRC)
    `RDQ_COV_FORMATS(cvtb64, RDQ_OP_CVTB64, `RDQ_COV_DEC_SRC)
    `RDQ_COV_FORMATS(cvtb128, RDQ_OP_CVTB128, `RDQ_COV_DEC_SRC)
  endgroup

  // ==========================================================================
  // Operand classes at E2
  // ==========================================================================
  // The declet scan runs on the E1 operands and is registered beside the
  // unpack flops, so both describe the operation in E2.
  logic [4:0] nc_pos0;
  logic [4:0] nc_pos1;
  logic nc_any0;
  logic nc_any1;

  always_ff @(posedge clk) begin
    nc_pos0 <= declet_scan(src0_e1, format_e1);
    nc_pos1 <= declet_scan(src1_e1, format_e1);
  end

  assign nc_any0 = nc_pos0 != 5'h1f;
  assign nc_any1 = nc_pos1 != 5'h1f;

  wire [2:0] cls0 = unp0_class_e2;
  wire [2:0] cls1 = unp1_class_e2;
  wire [2:0] cls2 = unp2_class_e2;
  wire finite0 = cls0 == RDQ_CL_ZERO || cls0 == RDQ_CL_SUB || cls0 == RDQ_CL_NORM;
  wire finite1 = cls1 == RDQ_CL_ZERO || cls1 == RDQ_CL_SUB || cls1 == RDQ_CL_NORM;

  wire hit_d32 = rst_n && valid_e2 && format_e2 == RDQ_FMT_D32;
  wire hit_d64 = rst_n && valid_e2 && format_e2 == RDQ_FMT_D64;
  wire hit_d128 = rst_n && valid_e2 && format_e2 == RDQ_FMT_D128;
  wire hit_b64 = rst_n && valid_e2 && format_e2 == RDQ_FMT_B64;
  wire hit_b128 = rst_n && valid_e2 && format_e2 == RDQ_FMT_B128;

  covergroup cg_class_d32 @(posedge clk);
    `RDQ_COV_DEC_SOURCE(cvtw_s0, hit_d32, RDQ_OP_CVTW, 0, 2)
    `RDQ_COV_DEC_SOURCE(st_s0, hit_d32, RDQ_OP_ST, 0, 2)
  endgroup

  covergroup cg_class_d64 @(posedge clk);
    `RDQ_COV_DEC_SOURCE(add_s0, hit_d64, RDQ_OP_ADD, 0, 5)
    `RDQ_COV_DEC_SOURCE(add_s1, hit_d64, RDQ_OP_ADD, 1, 5)
    `RDQ_COV_DEC_SOURCE(sub_s0, hit_d64, RDQ_OP_SUB, 0, 5)
    `RDQ_COV_DEC_SOURCE(sub_s1, hit_d64, RDQ_OP_SUB, 1, 5)
    `RDQ_COV_DEC_SOURCE(cmpq_s0, hit_d64, RDQ_OP_CMPQ, 0, 5)
    `RDQ_COV_DEC_SOURCE(cmpq_s1, hit_d64, RDQ_OP_CMPQ, 1, 5)
    `RDQ_COV_DEC_SOURCE(cmps_s0, hit_d64, RDQ_OP_CMPS, 0, 5)
    `RDQ_COV_DEC_SOURCE(cmps_s1, hit_d64, RDQ_OP_CMPS, 1, 5)
    `RDQ_COV_DEC_SOURCE(min_s0, hit_d64, RDQ_OP_MIN, 0, 5)
    `RDQ_COV_DEC_SOURCE(min_s1, hit_d64, RDQ_OP_MIN, 1, 5)
    `RDQ_COV_DEC_SOURCE(max_s0, hit_d64, RDQ_OP_MAX, 0, 5)
    `RDQ_COV_DEC_SOURCE(max_s1, hit_d64, RDQ_OP_MAX, 1, 5)
    `RDQ_COV_DEC_SOURCE(quant_s0, hit_d64, RDQ_OP_QUANT, 0, 5)
    `RDQ_COV_DEC_SOURCE(quant_s1, hit_d64, RDQ_OP_QUANT, 1, 5)
    `RDQ_COV_DEC_SOURCE(sameq_s0, hit_d64, RDQ_OP_SAMEQ, 0, 5)
    `RDQ_COV_DEC_SOURCE(sameq_s1, hit_d64, RDQ_OP_SAMEQ, 1, 5)
    `RDQ_COV_DEC_SOURCE(rint_s0, hit_d64, RDQ_OP_RINT, 0, 5)
    `RDQ_COV_DEC_SOURCE(rintx_s0, hit_d64, RDQ_OP_RINTX, 0, 5)
    `RDQ_COV_DEC_SOURCE(scaleb_s0, hit_d64, RDQ_OP_SCALEB, 0, 5)
    `RDQ_COV_DEC_SOURCE(logb_s0, hit_d64, RDQ_OP_LOGB, 0, 5)
    `RDQ_COV_DEC_SOURCE(class_s0, hit_d64, RDQ_OP_CLASS, 0, 5)
    `RDQ_COV_DEC_SOURCE(neg_s0, hit_d64, RDQ_OP_NEG, 0, 5)
    `RDQ_COV_DEC_SOURCE(abs_s0, hit_d64, RDQ_OP_ABS, 0, 5)
    `RDQ_COV_DEC_SOURCE(cpsgn_s0, hit_d64, RDQ_OP_CPSGN, 0, 5)
    `RDQ_COV_DEC_SOURCE(cpsgn_s1, hit_d64, RDQ_OP_CPSGN, 1, 5)
    `RDQ_COV_DEC_SOURCE(mul_s0, hit_d64, RDQ_OP_MUL, 0, 5)
    `RDQ_COV_DEC_SOURCE(mul_s1, hit_d64, RDQ_OP_MUL, 1, 5)
    `RDQ_COV_DEC_SOURCE(div_s0, hit_d64, RDQ_OP_DIV, 0, 5)
    `RDQ_COV_DEC_SOURCE(div_s1, hit_d64, RDQ_OP_DIV, 1, 5)
    `RDQ_COV_DEC_SOURCE(cvtw_s0, hit_d64, RDQ_OP_CVTW, 0, 5)
    `RDQ_COV_DEC_SOURCE(cvtn_s0, hit_d64, RDQ_OP_CVTN, 0, 5)
    `RDQ_COV_DEC_SOURCE(cvtfs_s0, hit_d64, RDQ_OP_CVTFS, 0, 5)
    `RDQ_COV_DEC_SOURCE(cvtfu_s0, hit_d64, RDQ_OP_CVTFU, 0, 5)
    `RDQ_COV_DEC_SOURCE(st_s0, hit_d64, RDQ_OP_ST, 0, 5)
  endgroup

  covergroup cg_class_d128 @(posedge clk);
    `RDQ_COV_DEC_SOURCE(add_s0, hit_d128, RDQ_OP_ADD, 0, 11)
    `RDQ_COV_DEC_SOURCE(add_s1, hit_d128, RDQ_OP_ADD, 1, 11)
    `RDQ_COV_DEC_SOURCE(sub_s0, hit_d128, RDQ_OP_SUB, 0, 11)
    `RDQ_COV_DEC_SOURCE(sub_s1, hit_d128, RDQ_OP_SUB, 1, 11)
    `RDQ_COV_DEC_SOURCE(cmpq_s0, hit_d128, RDQ_OP_CMPQ, 0, 11)
    `RDQ_COV_DEC_SOURCE(cmpq_s1, hit_d128, RDQ_OP_CMPQ, 1, 11)
    `RDQ_COV_DEC_SOURCE(cmps_s0, hit_d128, RDQ_OP_CMPS, 0, 11)
    `RDQ_COV_DEC_SOURCE(cmps_s1, hit_d128, RDQ_OP_CMPS, 1, 11)
    `RDQ_COV_DEC_SOURCE(min_s0, hit_d128, RDQ_OP_MIN, 0, 11)
    `RDQ_COV_DEC_SOURCE(min_s1, hit_d128, RDQ_OP_MIN, 1, 11)
    `RDQ_COV_DEC_SOURCE(max_s0, hit_d128, RDQ_OP_MAX, 0, 11)
    `RDQ_COV_DEC_SOURCE(max_s1, hit_d128, RDQ_OP_MAX, 1, 11)
    `RDQ_COV_DEC_SOURCE(quant_s0, hit_d128, RDQ_OP_QUANT, 0, 11)
    `RDQ_COV_DEC_SOURCE(quant_s1, hit_d128, RDQ_OP_QUANT, 1, 11)
    `RDQ_COV_DEC_SOURCE(sameq_s0, hit_d128, RDQ_OP_SAMEQ, 0, 11)
    `RDQ_COV_DEC_SOURCE(sameq_s1, hit_d128, RDQ_OP_SAMEQ, 1, 11)
    `RDQ_COV_DEC_SOURCE(rint_s0, hit_d128, RDQ_OP_RINT, 0, 11)
    `RDQ_COV_DEC_SOURCE(rintx_s0, hit_d128, RDQ_OP_RINTX, 0, 11)
    `RDQ_COV_DEC_SOURCE(scaleb_s0, hit_d128, RDQ_OP_SCALEB, 0, 11)
    `RDQ_COV_DEC_SOURCE(logb_s0, hit_d128, RDQ_OP_LOGB, 0, 11)
    `RDQ_COV_DEC_SOURCE(class_s0, hit_d128, RDQ_OP_CLASS, 0, 11)
    `RDQ_COV_DEC_SOURCE(neg_s0, hit_d128, RDQ_OP_NEG, 0, 11)
    `RDQ_COV_DEC_SOURCE(abs_s0, hit_d128, RDQ_OP_ABS, 0, 11)
    `RDQ_COV_DEC_SOURCE(cpsgn_s0, hit_d128, RDQ_OP_CPSGN, 0, 11)
    `RDQ_COV_DEC_SOURCE(cpsgn_s1, hit_d128, RDQ_OP_CPSGN, 1, 11)
    `RDQ_COV_DEC_SOURCE(mul_s0, hit_d128, RDQ_OP_MUL, 0, 11)
    `RDQ_COV_DEC_SOURCE(mul_s1, hit_d128, RDQ_OP_MUL, 1, 11)
    `RDQ_COV_DEC_SOURCE(div_s0, hit_d128, RDQ_OP_DIV, 0, 11)
    `RDQ_COV_DEC_SOURCE(div_s1, hit_d128, RDQ_OP_DIV, 1, 11)
    `RDQ_COV_DEC_SOURCE(cvtn_s0, hit_d128, RDQ_OP_CVTN, 0, 11)
    `RDQ_COV_DEC_SOURCE(cvtfs_s0, hit_d128, RDQ_OP_CVTFS, 0, 11)
    `RDQ_COV_DEC_SOURCE(cvtfu_s0, hit_d128, RDQ_OP_CVTFU, 0, 11)
    `RDQ_COV_DEC_SOURCE(st_s0, hit_d128, RDQ_OP_ST, 0, 11)
  endgroup

  covergroup cg_class_b64 @(posedge clk);
    `RDQ_COV_BIN_SOURCE(cvtw_s0, hit_b64, RDQ_OP_CVTW, 0)
    `RDQ_COV_BIN_SOURCE(st_s0, hit_b64, RDQ_OP_ST, 0)
  endgroup

  covergroup cg_class_b128 @(posedge clk);
    `RDQ_COV_BIN_SOURCE(add_s0, hit_b128, RDQ_OP_ADD, 0)
    `RDQ_COV_BIN_SOURCE(add_s1, hit_b128, RDQ_OP_ADD, 1)
    `RDQ_COV_BIN_SOURCE(sub_s0, hit_b128, RDQ_OP_SUB, 0)
    `RDQ_COV_BIN_SOURCE(sub_s1, hit_b128, RDQ_OP_SUB, 1)
    `RDQ_COV_BIN_SOURCE(cmpq_s0, hit_b128, RDQ_OP_CMPQ, 0)
    `RDQ_COV_BIN_SOURCE(cmpq_s1, hit_b128, RDQ_OP_CMPQ, 1)
    `RDQ_COV_BIN_SOURCE(cmps_s0, hit_b128, RDQ_OP_CMPS, 0)
    `RDQ_COV_BIN_SOURCE(cmps_s1, hit_b128, RDQ_OP_CMPS, 1)
    `RDQ_COV_BIN_SOURCE(min_s0, hit_b128, RDQ_OP_MIN, 0)
    `RDQ_COV_BIN_SOURCE(min_s1, hit_b128, RDQ_OP_MIN, 1)
    `RDQ_COV_BIN_SOURCE(max_s0, hit_b128, RDQ_OP_MAX, 0)
    `RDQ_COV_BIN_SOURCE(max_s1, hit_b128, RDQ_OP_MAX, 1)
    `RDQ_COV_BIN_SOURCE(rint_s0, hit_b128, RDQ_OP_RINT, 0)
    `RDQ_COV_BIN_SOURCE(rintx_s0, hit_b128, RDQ_OP_RINTX, 0)
    `RDQ_COV_BIN_SOURCE(class_s0, hit_b128, RDQ_OP_CLASS, 0)
    `RDQ_COV_BIN_SOURCE(neg_s0, hit_b128, RDQ_OP_NEG, 0)
    `RDQ_COV_BIN_SOURCE(abs_s0, hit_b128, RDQ_OP_ABS, 0)
    `RDQ_COV_BIN_SOURCE(cpsgn_s0, hit_b128, RDQ_OP_CPSGN, 0)
    `RDQ_COV_BIN_SOURCE(cpsgn_s1, hit_b128, RDQ_OP_CPSGN, 1)
    `RDQ_COV_BIN_SOURCE(mul_s0, hit_b128, RDQ_OP_MUL, 0)
    `RDQ_COV_BIN_SOURCE(mul_s1, hit_b128, RDQ_OP_MUL, 1)
    `RDQ_COV_BIN_SOURCE(fma_s0, hit_b128, RDQ_OP_FMA, 0)
    `RDQ_COV_BIN_SOURCE(fma_s1, hit_b128, RDQ_OP_FMA, 1)
    `RDQ_COV_BIN_SOURCE(fma_s2, hit_b128, RDQ_OP_FMA, 2)
    `RDQ_COV_BIN_SOURCE(div_s0, hit_b128, RDQ_OP_DIV, 0)
    `RDQ_COV_BIN_SOURCE(div_s1, hit_b128, RDQ_OP_DIV, 1)
    `RDQ_COV_BIN_SOURCE(sqrt_s0, hit_b128, RDQ_OP_SQRT, 0)
    `RDQ_COV_BIN_SOURCE(cvtn_s0, hit_b128, RDQ_OP_CVTN, 0)
    `RDQ_COV_BIN_SOURCE(cvtfs_s0, hit_b128, RDQ_OP_CVTFS, 0)
    `RDQ_COV_BIN_SOURCE(cvtfu_s0, hit_b128, RDQ_OP_CVTFU, 0)
    `RDQ_COV_BIN_SOURCE(st_s0, hit_b128, RDQ_OP_ST, 0)
  endgroup

  // ==========================================================================
  // Exponent gap at E2
  // ==========================================================================
  // Decimal: the right shift of Y that the aligner needs, against the leading
  // zeros of X. Binary: the exponent gap of an effective subtraction.
  wire add_sub_op_e2 = opcode_e2 == RDQ_OP_ADD || opcode_e2 == RDQ_OP_SUB;
  wire both_nonzero_e2 = (cls0 == RDQ_CL_SUB || cls0 == RDQ_CL_NORM) &&
      (cls1 == RDQ_CL_SUB || cls1 == RDQ_CL_NORM);
  wire x_is_0_e2 = unp0_exp_e2 >= unp1_exp_e2;
  wire [RDQ_EXP_W-1:0] gap_e2 = x_is_0_e2 ? unp0_exp_e2 - unp1_exp_e2 : unp1_exp_e2 - unp0_exp_e2;
  wire [RDQ_EXP_W-1:0] lzc_x_e2 = {8'd0, x_is_0_e2 ? unp0_lzc_e2 : unp1_lzc_e2};
  wire [1:0] dec_gap_e2 = (gap_e2 < lzc_x_e2) ? GAP_BELOW : (gap_e2 == lzc_x_e2) ? GAP_EQUAL :
      (gap_e2 - lzc_x_e2 < RDQ_EXP_W'(RDQ_WIN_DIG)) ? GAP_ABOVE : GAP_BEYOND;
  wire eff_sub_e2 = unp0_sign_e2 ^ unp1_sign_e2 ^ (opcode_e2 == RDQ_OP_SUB);
  wire [1:0] bin_gap_e2 = (gap_e2 > 16'd2) ? 2'd3 : gap_e2[1:0];
  wire gap_hit_e2 = rst_n && valid_e2 && add_sub_op_e2 && both_nonzero_e2;

  covergroup cg_gap @(posedge clk);
    cp_d64: coverpoint dec_gap_e2 iff (gap_hit_e2 && format_e2 == RDQ_FMT_D64) {
      bins below = {GAP_BELOW};
      bins equal = {GAP_EQUAL};
      bins above = {GAP_ABOVE};
      bins beyond = {GAP_BEYOND};
    }
    cp_d128: coverpoint dec_gap_e2 iff (gap_hit_e2 && format_e2 == RDQ_FMT_D128) {
      bins below = {GAP_BELOW};
      bins equal = {GAP_EQUAL};
      bins above = {GAP_ABOVE};
      bins beyond = {GAP_BEYOND};
    }
    cp_b128_sub: coverpoint bin_gap_e2 iff (gap_hit_e2 && format_e2 == RDQ_FMT_B128 && eff_sub_e2) {
      bins gap0 = {2'd0}; bins gap1 = {2'd1}; bins gap2 = {2'd2}; bins far = {2'd3};
    }
  endgroup

  // ==========================================================================
  // E2 facts carried to E6 and E8
  // ==========================================================================
  // Pipeline operations move one stage a cycle with no stall, so a shift
  // line keeps them beside the operation.
  logic [3:0] full_line;
  always_ff @(posedge clk) begin
    full_line <= {full_line[2:0], unp0_lzc_e2 == '0 && unp1_lzc_e2 == '0 && both_nonzero_e2};
  end
  wire full_e6 = full_line[3];

  // ==========================================================================
  // Candidate select at E6
  // ==========================================================================
  wire sel_hit_e6 = rst_n && valid_e6 && !add_spec_e6 &&
      (opcode_e6 == RDQ_OP_ADD || opcode_e6 == RDQ_OP_SUB);
  wire sel_hc_e6 = add_sub_e6 && !add_cout_e6;
  wire [1:0] sel_e6 = sel_hc_e6 ? SEL_HC : add_cin_e6 ? SEL_H1 : SEL_H0;
  wire carry_e6 = !add_sub_e6 && (add_cin_e6 ? add_cout1_e6 : add_cout_e6);
  wire dec_e6 = format_e6 == RDQ_FMT_D64 || format_e6 == RDQ_FMT_D128;

  logic [1:0] hc_line;
  logic signed [RDQ_EXP_W-1:0] pref_e7;
  logic signed [RDQ_EXP_W-1:0] pref_e8;
  always_ff @(posedge clk) begin
    hc_line <= {hc_line[0], sel_hit_e6 && dec_e6 && sel_hc_e6 && full_e6};
    pref_e7 <= add_pref_e6;
    pref_e8 <= pref_e7;
  end
  wire hc_full_e8 = hc_line[1];

  covergroup cg_select @(posedge clk);
    cp_d64: coverpoint sel_e6 iff (sel_hit_e6 && format_e6 == RDQ_FMT_D64) {
      bins h0 = {SEL_H0}; bins h1 = {SEL_H1}; bins hc = {SEL_HC};
    }
    cp_d128: coverpoint sel_e6 iff (sel_hit_e6 && format_e6 == RDQ_FMT_D128) {
      bins h0 = {SEL_H0}; bins h1 = {SEL_H1}; bins hc = {SEL_HC};
    }
    cp_b128: coverpoint sel_e6 iff (sel_hit_e6 && format_e6 == RDQ_FMT_B128) {
      bins h0 = {SEL_H0}; bins h1 = {SEL_H1}; bins hc = {SEL_HC};
    }
    cp_b128_near: coverpoint add_near_e6 iff (sel_hit_e6 && format_e6 == RDQ_FMT_B128 && add_sub_e6) {
      bins near = {1'b1}; bins far = {1'b0};
    }
    `RDQ_COV_HIT(d128_carry_out, sel_hit_e6 && format_e6 == RDQ_FMT_D128 && carry_e6)
  endgroup

  // ==========================================================================
  // Exact comparison of ADD and SUB at E8
  // ==========================================================================
  // The align bundle gives the exact value as +/-(X +/- (Y + sticky x eps))
  // at the weight of window position 0. The rounded result is scaled to that
  // weight and compared, which tells a rounding away from zero (up) from a
  // truncation (down).
  logic [3:0] ex_valid;
  logic [RDQ_WIN_W-1:0] ex_x[4];
  logic [RDQ_WIN_W-1:0] ex_y[4];
  logic [3:0] ex_sticky;
  logic [3:0] ex_sub;
  logic [3:0] ex_sign;
  logic [RDQ_EXP_W-1:0] ex_exp[4];

  wire ex_take_e4 = valid_e4 && !mul_valid_e4 && !aln_spec_e4 &&
      (opcode_e4 == RDQ_OP_ADD || opcode_e4 == RDQ_OP_SUB);

  always_ff @(posedge clk) begin
    ex_valid  <= {ex_valid[2:0], ex_take_e4};
    ex_sticky <= {ex_sticky[2:0], aln_sticky_e4};
    ex_sub    <= {ex_sub[2:0], aln_sub_e4};
    ex_sign   <= {ex_sign[2:0], aln_sign_e4};
    ex_x[0]   <= aln_x_e4;
    ex_y[0]   <= aln_y_e4;
    ex_exp[0] <= aln_exp_e4;
    for (int stage = 1; stage < 4; stage++) begin
      ex_x[stage]   <= ex_x[stage-1];
      ex_y[stage]   <= ex_y[stage-1];
      ex_exp[stage] <= ex_exp[stage-1];
    end
  end

  wire add_e8 = rst_n && valid_e8 && ex_valid[3] &&
      (opcode_e8 == RDQ_OP_ADD || opcode_e8 == RDQ_OP_SUB);
  wire dec_e8 = format_e8 == RDQ_FMT_D64 || format_e8 == RDQ_FMT_D128;

  logic [1:0] round_dir;
  logic exact_small;

  always_comb begin
    logic [NUM_W-1:0] x_value;
    logic [NUM_W-1:0] y_value;
    logic [NUM_W-1:0] r_value;
    logic [NUM_W-1:0] v_value;
    logic [NUM_W-1:0] diff;
    logic [NUM_W-1:0] limit;
    int bias;
    int qmax;
    int digits;
    int shift;
    int room;
    int result_exp;
    logic diff_pos;

    result_exp = 0;
    diff = '0;
    diff_pos = 1'b0;
    round_dir = DIR_NONE;
    exact_small = 1'b0;
    x_value = dec_e8 ? bcd_value(ex_x[3]) : NUM_W'(ex_x[3]);
    y_value = dec_e8 ? bcd_value(ex_y[3]) : NUM_W'(ex_y[3]);
    v_value = ex_sub[3] ? x_value - y_value : x_value + y_value;
    bias = (format_e8 == RDQ_FMT_D64) ? RDQ_D64_BIAS : RDQ_D128_BIAS;
    qmax = (format_e8 == RDQ_FMT_D64) ? RDQ_D64_QMAX : RDQ_D128_QMAX;
    digits = (format_e8 == RDQ_FMT_D64) ? RDQ_DIG16 : RDQ_DIG34;
    if (dec_e8) begin
      r_value = bcd_value({8'd0, rnd_coef_e8});
      shift   = int'(rnd_exp_e8) - bias - int'($signed(ex_exp[3]));
    end else begin
      r_value = NUM_W'(rnd_coef_e8[RDQ_BSIG_W-1:0]);
      result_exp = (rnd_exp_e8 == '0) ? 1 : int'(rnd_exp_e8);
      shift = result_exp - RDQ_B128_BIAS - (RDQ_BSIG_W - 1) - int'($signed(ex_exp[3]));
    end

    // Sign of R - exact, taken in the frame where X is positive. With R - V
    // zero the sticky part alone decides: below V for an addition, above it
    // for a subtraction.
    if (!rnd_flags_e8[RDQ_FLAG_NX]) begin
      round_dir = DIR_EXACT;
    end else if (rnd_class_e8 == RDQ_CL_NORM && !rnd_flags_e8[RDQ_FLAG_OF] &&
                 shift >= 0 && shift < SHIFT_LIMIT) begin
      r_value = power_up(r_value, shift, dec_e8);
      diff = ((rnd_sign_e8 == ex_sign[3]) ? r_value : -r_value) - v_value;
      diff_pos = (diff != '0) ? !diff[NUM_W-1] : ex_sub[3];
      if (diff != '0 || ex_sticky[3]) begin
        round_dir = (diff_pos ^ ex_sign[3] ^ rnd_sign_e8) ? DIR_UP : DIR_DOWN;
      end
    end

    // Exact value below 10^P at qmax, so an overflow came from the rounding
    // carry alone
    room = digits + qmax - int'($signed(ex_exp[3]));
    limit = power_up(NUM_W'(1), (room < 0) ? 0 : room, 1'b1);
    exact_small = dec_e8 && room >= 0 && room < SHIFT_LIMIT &&
        ((v_value[NUM_W-1] ? -v_value : v_value) < limit);
  end

  covergroup cg_round @(posedge clk);
    `RDQ_COV_ROUND(d64_rne, add_e8 && format_e8 == RDQ_FMT_D64, RDQ_RM_RNE)
    `RDQ_COV_ROUND(d64_rup, add_e8 && format_e8 == RDQ_FMT_D64, RDQ_RM_RUP)
    `RDQ_COV_ROUND(d64_rdn, add_e8 && format_e8 == RDQ_FMT_D64, RDQ_RM_RDN)
    `RDQ_COV_ROUND(d64_rna, add_e8 && format_e8 == RDQ_FMT_D64, RDQ_RM_RNA)
    `RDQ_COV_ROUND(d128_rne, add_e8 && format_e8 == RDQ_FMT_D128, RDQ_RM_RNE)
    `RDQ_COV_ROUND(d128_rup, add_e8 && format_e8 == RDQ_FMT_D128, RDQ_RM_RUP)
    `RDQ_COV_ROUND(d128_rdn, add_e8 && format_e8 == RDQ_FMT_D128, RDQ_RM_RDN)
    `RDQ_COV_ROUND(d128_rna, add_e8 && format_e8 == RDQ_FMT_D128, RDQ_RM_RNA)
    `RDQ_COV_ROUND(b128_rne, add_e8 && format_e8 == RDQ_FMT_B128, RDQ_RM_RNE)
    `RDQ_COV_ROUND(b128_rup, add_e8 && format_e8 == RDQ_FMT_B128, RDQ_RM_RUP)
    `RDQ_COV_ROUND(b128_rdn, add_e8 && format_e8 == RDQ_FMT_B128, RDQ_RM_RDN)
    `RDQ_COV_ROUND(b128_rna, add_e8 && format_e8 == RDQ_FMT_B128, RDQ_RM_RNA)
    // Toward zero never rounds a magnitude up
    cp_d64_rtz: coverpoint round_dir iff (add_e8 && format_e8 == RDQ_FMT_D64 && rm_e8 == RDQ_RM_RTZ) {
      bins exact = {DIR_EXACT}; bins down = {DIR_DOWN};
    }
    cp_d128_rtz: coverpoint round_dir
        iff (add_e8 && format_e8 == RDQ_FMT_D128 && rm_e8 == RDQ_RM_RTZ) {
      bins exact = {DIR_EXACT}; bins down = {DIR_DOWN};
    }
    cp_b128_rtz: coverpoint round_dir
        iff (add_e8 && format_e8 == RDQ_FMT_B128 && rm_e8 == RDQ_RM_RTZ) {
      bins exact = {DIR_EXACT}; bins down = {DIR_DOWN};
    }
  endgroup

  // ==========================================================================
  // Decimal corner cases at E8
  // ==========================================================================
  wire hc_zero_e8 = add_e8 && hc_full_e8 && rnd_class_e8 == RDQ_CL_ZERO;
  wire hc_value_e8 = add_e8 && hc_full_e8 && rnd_class_e8 == RDQ_CL_NORM;

  function automatic logic [RDQ_EXP_W-1:0] qmax_biased(input logic [RDQ_FMT_W-1:0] format);
    case (format)
      RDQ_FMT_D32: return RDQ_EXP_W'(RDQ_D32_QMAX + RDQ_D32_BIAS);
      RDQ_FMT_D64: return RDQ_EXP_W'(RDQ_D64_QMAX + RDQ_D64_BIAS);
      default: return RDQ_EXP_W'(RDQ_D128_QMAX + RDQ_D128_BIAS);
    endcase
  endfunction

  // Result format, which narrowing changes
  wire cvtn_e8 = opcode_e8 == RDQ_OP_CVTN;
  logic [RDQ_FMT_W-1:0] res_format_e8;
  always_comb begin
    res_format_e8 = format_e8;
    if (cvtn_e8) begin
      case (format_e8)
        RDQ_FMT_D64: res_format_e8 = RDQ_FMT_D32;
        RDQ_FMT_D128: res_format_e8 = RDQ_FMT_D64;
        default: res_format_e8 = RDQ_FMT_B64;
      endcase
    end
  end

  wire res_dec_e8 = res_format_e8 == RDQ_FMT_D32 || res_format_e8 == RDQ_FMT_D64 ||
      res_format_e8 == RDQ_FMT_D128;
  wire signed [RDQ_EXP_W-1:0] qmax_res_e8 = (res_format_e8 == RDQ_FMT_D32) ? RDQ_EXP_W'(RDQ_D32_QMAX) :
      (res_format_e8 == RDQ_FMT_D64) ? RDQ_EXP_W'(RDQ_D64_QMAX) : RDQ_EXP_W'(RDQ_D128_QMAX);
  wire at_qmax_e8 = rnd_exp_e8 == qmax_biased(res_format_e8);
  wire one_lead_e8 = (format_e8 == RDQ_FMT_D64) ?
      rnd_coef_e8 == {{(RDQ_COEF_W - 64) {1'b0}}, 4'd1, 60'd0} :
      rnd_coef_e8 == {4'd1, 132'd0};

  // Arithmetic results that pass the rounder
  logic arith_e8;
  always_comb begin
    case (opcode_e8)
      RDQ_OP_ADD, RDQ_OP_SUB, RDQ_OP_MUL, RDQ_OP_FMA, RDQ_OP_DIV, RDQ_OP_SQRT, RDQ_OP_CVTN,
      RDQ_OP_SCALEB, RDQ_OP_QUANT, RDQ_OP_RINTX:
      arith_e8 = 1'b1;
      default: arith_e8 = 1'b0;
    endcase
  end
  wire res_hit_e8 = rst_n && valid_e8 && arith_e8;

  wire foldown_e8 = res_hit_e8 && res_dec_e8 && rnd_class_e8 == RDQ_CL_NORM &&
      !rnd_flags_e8[RDQ_FLAG_NX] && !rnd_flags_e8[RDQ_FLAG_OF] && at_qmax_e8 &&
      pref_e8 > qmax_res_e8;

  covergroup cg_decimal @(posedge clk);
    `RDQ_COV_HIT(d64_hc_full, hc_value_e8 && format_e8 == RDQ_FMT_D64)
    `RDQ_COV_HIT(d128_hc_full, hc_value_e8 && format_e8 == RDQ_FMT_D128)
    cp_d64_hc_zero: coverpoint rm_e8 iff (hc_zero_e8 && format_e8 == RDQ_FMT_D64) {
      bins rne = {RDQ_RM_RNE};
      bins rtz = {RDQ_RM_RTZ};
      bins rup = {RDQ_RM_RUP};
      bins rdn = {RDQ_RM_RDN};
      bins rna = {RDQ_RM_RNA};
    }
    cp_d128_hc_zero: coverpoint rm_e8 iff (hc_zero_e8 && format_e8 == RDQ_FMT_D128) {
      bins rne = {RDQ_RM_RNE};
      bins rtz = {RDQ_RM_RTZ};
      bins rup = {RDQ_RM_RUP};
      bins rdn = {RDQ_RM_RDN};
      bins rna = {RDQ_RM_RNA};
    }
    `RDQ_COV_HIT(d64_carry_qmax_overflow,
                 add_e8 && format_e8 == RDQ_FMT_D64 && rnd_flags_e8[RDQ_FLAG_OF] && exact_small)
    `RDQ_COV_HIT(d128_carry_qmax_overflow,
                 add_e8 && format_e8 == RDQ_FMT_D128 && rnd_flags_e8[RDQ_FLAG_OF] && exact_small)
    `RDQ_COV_HIT(
        d64_carry_to_qmax,
        add_e8 && format_e8 == RDQ_FMT_D64 && round_dir == DIR_UP && at_qmax_e8 && one_lead_e8)
    `RDQ_COV_HIT(
        d128_carry_to_qmax,
        add_e8 && format_e8 == RDQ_FMT_D128 && round_dir == DIR_UP && at_qmax_e8 && one_lead_e8)
    `RDQ_COV_HIT(d64_foldown, foldown_e8 && res_format_e8 == RDQ_FMT_D64)
    `RDQ_COV_HIT(d128_foldown, foldown_e8 && res_format_e8 == RDQ_FMT_D128)
  endgroup

  // ==========================================================================
  // Result classes at E8
  // ==========================================================================
  wire [14:0] b128_exp_e8 = pak_data_e8[126:112];
  wire b128_frac_nz_e8 = |pak_data_e8[111:0];
  wire [10:0] b64_exp_e8 = pak_data_e8[62:52];
  wire b64_frac_nz_e8 = |pak_data_e8[51:0];
  wire res_b64_e8 = res_format_e8 == RDQ_FMT_B64;
  wire bin_sub_e8 = res_b64_e8 ? (b64_exp_e8 == '0 && b64_frac_nz_e8) :
      (b128_exp_e8 == '0 && b128_frac_nz_e8);
  wire bin_min_norm_e8 = res_b64_e8 ? (b64_exp_e8 == 11'd1 && !b64_frac_nz_e8) :
      (b128_exp_e8 == 15'd1 && !b128_frac_nz_e8);
  wire res_zero_e8 = rnd_class_e8 == RDQ_CL_ZERO;
  wire res_finite_e8 = rnd_class_e8 == RDQ_CL_ZERO || rnd_class_e8 == RDQ_CL_NORM;
  wire flag_nx_e8 = rnd_flags_e8[RDQ_FLAG_NX];
  wire flag_uf_e8 = rnd_flags_e8[RDQ_FLAG_UF];
  wire flag_of_e8 = rnd_flags_e8[RDQ_FLAG_OF];

  // A directed attribute that moved the magnitude up
  wire directed_up_e8 = (rm_e8 == RDQ_RM_RUP && !rnd_sign_e8) ||
      (rm_e8 == RDQ_RM_RDN && rnd_sign_e8);

  logic [3:0] res_kind_e8;
  localparam [3:0] RES_EXACT = 4'd0;
  localparam [3:0] RES_INEXACT = 4'd1;
  localparam [3:0] RES_UF_SUB = 4'd2;
  localparam [3:0] RES_UF_ZERO = 4'd3;
  localparam [3:0] RES_OVERFLOW = 4'd4;
  localparam [3:0] RES_UF_MIN_NORM = 4'd5;
  localparam [3:0] RES_NOT_TINY = 4'd6;
  localparam [3:0] RES_OTHER = 4'd15;

  always_comb begin
    res_kind_e8 = RES_OTHER;
    if (flag_of_e8) res_kind_e8 = RES_OVERFLOW;
    else if (flag_uf_e8 && res_zero_e8) res_kind_e8 = RES_UF_ZERO;
    else if (flag_uf_e8 && !res_dec_e8 && bin_min_norm_e8) res_kind_e8 = RES_UF_MIN_NORM;
    else if (flag_uf_e8 && (res_dec_e8 || bin_sub_e8)) res_kind_e8 = RES_UF_SUB;
    else if (!res_dec_e8 && bin_min_norm_e8 && flag_nx_e8 && directed_up_e8)
      res_kind_e8 = RES_NOT_TINY;
    else if (res_finite_e8 && flag_nx_e8) res_kind_e8 = RES_INEXACT;
    else if (res_finite_e8) res_kind_e8 = RES_EXACT;
  end

  covergroup cg_result @(posedge clk);
    cp_d32: coverpoint res_kind_e8 iff (res_hit_e8 && res_format_e8 == RDQ_FMT_D32) {
      bins exact = {RES_EXACT};
      bins inexact = {RES_INEXACT};
      bins underflow = {RES_UF_SUB};
      bins underflow_zero = {RES_UF_ZERO};
      bins overflow = {RES_OVERFLOW};
    }
    cp_d64: coverpoint res_kind_e8 iff (res_hit_e8 && res_format_e8 == RDQ_FMT_D64) {
      bins exact = {RES_EXACT};
      bins inexact = {RES_INEXACT};
      bins underflow = {RES_UF_SUB};
      bins underflow_zero = {RES_UF_ZERO};
      bins overflow = {RES_OVERFLOW};
    }
    cp_d128: coverpoint res_kind_e8 iff (res_hit_e8 && res_format_e8 == RDQ_FMT_D128) {
      bins exact = {RES_EXACT};
      bins inexact = {RES_INEXACT};
      bins underflow = {RES_UF_SUB};
      bins underflow_zero = {RES_UF_ZERO};
      bins overflow = {RES_OVERFLOW};
    }
    cp_b64: coverpoint res_kind_e8 iff (res_hit_e8 && res_format_e8 == RDQ_FMT_B64) {
      bins exact = {RES_EXACT};
      bins inexact = {RES_INEXACT};
      bins underflow = {RES_UF_SUB};
      bins underflow_zero = {RES_UF_ZERO};
      bins overflow = {RES_OVERFLOW};
      bins tiny_min_normal = {RES_UF_MIN_NORM};
      bins not_tiny_after_rounding = {RES_NOT_TINY};
    }
    cp_b128: coverpoint res_kind_e8 iff (res_hit_e8 && res_format_e8 == RDQ_FMT_B128) {
      bins exact = {RES_EXACT};
      bins inexact = {RES_INEXACT};
      bins underflow = {RES_UF_SUB};
      bins underflow_zero = {RES_UF_ZERO};
      bins overflow = {RES_OVERFLOW};
      bins tiny_min_normal = {RES_UF_MIN_NORM};
      bins not_tiny_after_rounding = {RES_NOT_TINY};
    }
  endgroup

  // ==========================================================================
  // FMA cancellation
  // ==========================================================================
  // The addend class is queued at E2 and taken when the FMA leaves E8. A
  // trap flush empties the multiplier, so it empties the queue too.
  logic [FIFO_DEPTH-1:0] fma_norm_q;
  logic [2:0] fma_count_q;
  wire fma_in_e2 = valid_e2 && opcode_e2 == RDQ_OP_FMA && format_e2 == RDQ_FMT_B128;
  wire fma_out_e8 = valid_e8 && opcode_e8 == RDQ_OP_FMA && format_e8 == RDQ_FMT_B128 &&
      fma_count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fma_norm_q  <= '0;
      fma_count_q <= '0;
    end else if (flush) begin
      fma_count_q <= '0;
    end else begin
      if (fma_out_e8) fma_norm_q <= fma_norm_q >> 1;
      if (fma_in_e2) begin
        fma_norm_q[2'(fma_count_q-3'(fma_out_e8))] <= cls2 == RDQ_CL_NORM;
      end
      fma_count_q <= fma_count_q + 3'(fma_in_e2) - 3'(fma_out_e8);
    end
  end

  wire fma_cancel_e8 = rst_n && fma_out_e8 && fma_norm_q[0] && bin_sub_e8;

  covergroup cg_fma @(posedge clk);
    cp_cancel_subnormal: coverpoint flag_nx_e8 iff (fma_cancel_e8) {
      bins exact = {1'b0}; bins inexact = {1'b1};
    }
  endgroup

  // ==========================================================================
  // Loads outstanding at the memory port
  // ==========================================================================
  logic [RDQ_LQ_DEPTH-1:0] ld_out_q;
  logic [AGE_W-1:0] ld_age_q[RDQ_LQ_DEPTH];
  logic [AGE_W-1:0] ld_seq_q;

  wire ld_accept = mreq_valid && mreq_ready && !mreq_write;
  wire rsp_hit = mrsp_valid && ld_out_q[mrsp_tag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_out_q <= '0;
      ld_seq_q <= '0;
    end else begin
      if (rsp_hit) ld_out_q[mrsp_tag] <= 1'b0;
      if (ld_accept) begin
        ld_out_q[mreq_tag] <= 1'b1;
        ld_seq_q <= ld_seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ld_accept) ld_age_q[mreq_tag] <= ld_seq_q;
  end

  // A response to a load that is not the oldest outstanding one
  logic rsp_out_of_order;
  always_comb begin
    rsp_out_of_order = 1'b0;
    for (int tag = 0; tag < RDQ_LQ_DEPTH; tag++) begin
      if (ld_out_q[tag] && tag != int'(mrsp_tag) && $signed(ld_age_q[tag] - ld_age_q[mrsp_tag]) < 0)
        rsp_out_of_order = 1'b1;
    end
  end

  wire loads_out = ld_out_q != '0;
  wire store_waiting = mreq_valid && mreq_write && !mreq_ready;

  // ==========================================================================
  // Completion buffer and report queue
  // ==========================================================================
  // Issued minus retired operations is exact while no trap has discarded
  // any since reset. At 80 both the buffer and the report queue are full.
  logic [COUNT_W-1:0] held_q;
  logic clean_q;
  wire retired = retire_valid && retire_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q  <= '0;
      clean_q <= 1'b1;
    end else begin
      held_q <= held_q + COUNT_W'(obs_is_fire) - COUNT_W'(retired);
      if (flush) clean_q <= 1'b0;
    end
  end

  // A divide refused early commit keeps its entry until it has finished, so
  // 15 younger issues before its result fill the buffer.
  logic div_track_q;
  logic div_refused_q;
  logic [COUNT_W-1:0] div_younger_q;
  wire div_in_e1 = valid_e1 && (opcode_e1 == RDQ_OP_DIV || opcode_e1 == RDQ_OP_SQRT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_track_q   <= 1'b0;
      div_refused_q <= 1'b0;
      div_younger_q <= '0;
    end else if (flush || obs_dwb_fire) begin
      div_track_q   <= 1'b0;
      div_refused_q <= 1'b0;
      div_younger_q <= '0;
    end else begin
      if (div_in_e1) begin
        div_track_q   <= 1'b1;
        div_refused_q <= 1'b0;
        div_younger_q <= COUNT_W'(obs_is_fire);
      end else if (div_track_q) begin
        div_younger_q <= div_younger_q + COUNT_W'(obs_is_fire);
      end
      if (div_track_q && div_ec_valid) begin
        div_refused_q <= !div_ec_ok;
        if (div_ec_ok) div_track_q <= 1'b0;
      end
    end
  end

  covergroup cg_queues @(posedge clk);
    `RDQ_COV_HIT(
        cb_full_behind_divide,
        rst_n && div_track_q && div_refused_q && div_younger_q >= COUNT_W'(RDQ_CB_DEPTH - 1))
    `RDQ_COV_HIT(cb_and_rq_full, rst_n && clean_q && held_q == COUNT_W'(CB_REPORT_TOTAL))
    `RDQ_COV_HIT(lq_full, rst_n && lq_full)
    `RDQ_COV_HIT(sq_full, rst_n && sq_full)
    `RDQ_COV_HIT(eight_loads, rst_n && ld_out_q == '1)
    `RDQ_COV_HIT(eight_loads_out_of_order, rst_n && ld_out_q == '1 && rsp_hit && rsp_out_of_order)
    `RDQ_COV_HIT(load_behind_store, rst_n && ld_alloc && sq_overlap != '0)
  endgroup

  // ==========================================================================
  // Traps
  // ==========================================================================
  wire trap_report = rst_n && retire_valid && retire_ready && retire_trap;
  wire trap_take = rst_n && flush;

  covergroup cg_trap @(posedge clk);
    cp_cause: coverpoint retire_cause iff (trap_report) {
      bins nv = {RDQ_CAUSE_NV};
      bins dz = {RDQ_CAUSE_DZ};
      bins of = {RDQ_CAUSE_OF};
      bins uf = {RDQ_CAUSE_UF};
      bins nx = {RDQ_CAUSE_NX};
      bins ill = {RDQ_CAUSE_ILL};
      bins lderr = {RDQ_CAUSE_LDERR};
      bins chk = {RDQ_CAUSE_CHK};
      bins par = {RDQ_CAUSE_PAR};
    }
    `RDQ_COV_HIT(load_outstanding, trap_take && loads_out)
    `RDQ_COV_HIT(store_waiting, trap_take && store_waiting)
    `RDQ_COV_HIT(bmul_busy, trap_take && bmul_busy)
    `RDQ_COV_HIT(dmul_busy, trap_take && dmul_busy)
    `RDQ_COV_HIT(ddiv_busy, trap_take && ddiv_busy)
    `RDQ_COV_HIT(bdiv_busy, trap_take && bdiv_busy)
    `RDQ_COV_HIT(stage_e1, trap_take && valid_e1)
    `RDQ_COV_HIT(stage_e2, trap_take && valid_e2)
    `RDQ_COV_HIT(stage_e3, trap_take && valid_e3)
    `RDQ_COV_HIT(stage_e4, trap_take && valid_e4)
    `RDQ_COV_HIT(stage_e5, trap_take && valid_e5)
    `RDQ_COV_HIT(stage_e6, trap_take && valid_e6)
    `RDQ_COV_HIT(stage_e7, trap_take && valid_e7)
    `RDQ_COV_HIT(stage_e8, trap_take && valid_e8)
  endgroup

  // ==========================================================================
  // Detected errors
  // ==========================================================================
  wire chk_report = trap_report && retire_cause == RDQ_CAUSE_CHK;
  wire par_report = trap_report && retire_cause == RDQ_CAUSE_PAR;
  wire defer_take = rst_n && (div_error || store_error);

  covergroup cg_error @(posedge clk);
    `RDQ_COV_HIT(chk_add, chk_report && retire_host[RDQ_CHK_ADD])
    `RDQ_COV_HIT(chk_bmul, chk_report && retire_host[RDQ_CHK_BMUL])
    `RDQ_COV_HIT(chk_bfma, chk_report && retire_host[RDQ_CHK_BFMA])
    `RDQ_COV_HIT(chk_bcvt, chk_report && retire_host[RDQ_CHK_BCVT])
    `RDQ_COV_HIT(chk_dmul, chk_report && retire_host[RDQ_CHK_DMUL])
    `RDQ_COV_HIT(chk_dfma, chk_report && retire_host[RDQ_CHK_DFMA])
    `RDQ_COV_HIT(chk_ddiv, chk_report && retire_host[RDQ_CHK_DDIV])
    `RDQ_COV_HIT(chk_bdiv, chk_report && retire_host[RDQ_CHK_BDIV])
    `RDQ_COV_HIT(chk_store, chk_report && retire_host[RDQ_CHK_STORE])
    `RDQ_COV_HIT(par_s0, par_report && retire_host[RDQ_PSRC_S0])
    `RDQ_COV_HIT(par_s1, par_report && retire_host[RDQ_PSRC_S1])
    `RDQ_COV_HIT(par_s2, par_report && retire_host[RDQ_PSRC_S2])
    `RDQ_COV_HIT(par_entry, par_report && retire_host[RDQ_PSRC_ENTRY])
    `RDQ_COV_HIT(defer_divide, rst_n && div_error)
    `RDQ_COV_HIT(defer_store, rst_n && store_error)
    `RDQ_COV_HIT(defer_outstanding, defer_take && trap_pending)
  endgroup

  // ==========================================================================
  // Early commit per trap enable
  // ==========================================================================
  // The decision is registered, so the flags that could be raised and the
  // operation are registered beside it.
  logic [RDQ_FLAG_W-1:0] ec_can_q;
  logic ec_sqrt_q;
  always_ff @(posedge clk) begin
    ec_can_q  <= ec_can_e2;
    ec_sqrt_q <= opcode_e2 == RDQ_OP_SQRT;
  end

  logic [RDQ_FLAG_W-1:0][1:0] ec_code;
  always_comb begin
    for (int flag = 0; flag < RDQ_FLAG_W; flag++) begin
      ec_code[flag] = div_ec_ok ? EC_TAKEN : (ec_can_q[flag] ? EC_REFUSED : EC_OTHER);
    end
  end

  wire ec_div = rst_n && div_ec_valid && !ec_sqrt_q;
  wire ec_sqrt = rst_n && div_ec_valid && ec_sqrt_q;

  covergroup cg_early @(posedge clk);
    cp_div_nv: coverpoint ec_code[RDQ_FLAG_NV] iff (ec_div && trap_enables[RDQ_FLAG_NV]) {
      bins taken = {EC_TAKEN}; bins refused = {EC_REFUSED};
    }
    cp_div_dz: coverpoint ec_code[RDQ_FLAG_DZ] iff (ec_div && trap_enables[RDQ_FLAG_DZ]) {
      bins taken = {EC_TAKEN}; bins refused = {EC_REFUSED};
    }
    cp_div_of: coverpoint ec_code[RDQ_FLAG_OF] iff (ec_div && trap_enables[RDQ_FLAG_OF]) {
      bins taken = {EC_TAKEN}; bins refused = {EC_REFUSED};
    }
    cp_div_uf: coverpoint ec_code[RDQ_FLAG_UF] iff (ec_div && trap_enables[RDQ_FLAG_UF]) {
      bins taken = {EC_TAKEN}; bins refused = {EC_REFUSED};
    }
    cp_div_nx: coverpoint ec_code[RDQ_FLAG_NX] iff (ec_div && trap_enables[RDQ_FLAG_NX]) {
      bins taken = {EC_TAKEN}; bins refused = {EC_REFUSED};
    }
    // A square root never raises DZ, OF or UF, so those enables never refuse it
    cp_sqrt_nv: coverpoint ec_code[RDQ_FLAG_NV] iff (ec_sqrt && trap_enables[RDQ_FLAG_NV]) {
      bins taken = {EC_TAKEN}; bins refused = {EC_REFUSED};
    }
    cp_sqrt_dz: coverpoint ec_code[RDQ_FLAG_DZ] iff (ec_sqrt && trap_enables[RDQ_FLAG_DZ]) {
      bins taken = {EC_TAKEN};
    }
    cp_sqrt_of: coverpoint ec_code[RDQ_FLAG_OF] iff (ec_sqrt && trap_enables[RDQ_FLAG_OF]) {
      bins taken = {EC_TAKEN};
    }
    cp_sqrt_uf: coverpoint ec_code[RDQ_FLAG_UF] iff (ec_sqrt && trap_enables[RDQ_FLAG_UF]) {
      bins taken = {EC_TAKEN};
    }
    cp_sqrt_nx: coverpoint ec_code[RDQ_FLAG_NX] iff (ec_sqrt && trap_enables[RDQ_FLAG_NX]) {
      bins taken = {EC_TAKEN}; bins refused = {EC_REFUSED};
    }
  endgroup

  // ==========================================================================
  // Radix conversions at issue
  // ==========================================================================
  // The binary multiplier classes are told apart at E1, so the last
  // operation that took the multiplier is known while the next one waits in
  // IS. There the decode tells a legal conversion from the other classes.
  function automatic logic to_decimal(input logic [RDQ_OPC_W-1:0] opcode);
    return opcode == RDQ_OP_CVTD32 || opcode == RDQ_OP_CVTD64 || opcode == RDQ_OP_CVTD128;
  endfunction

  function automatic logic to_binary(input logic [RDQ_OPC_W-1:0] opcode);
    return opcode == RDQ_OP_CVTB64 || opcode == RDQ_OP_CVTB128;
  endfunction

  function automatic logic mul_class(input logic [RDQ_OPC_W-1:0] opcode,
                                     input logic [RDQ_FMT_W-1:0] format);
    logic integer_cvt;
    integer_cvt = opcode == RDQ_OP_CVTSF || opcode == RDQ_OP_CVTUF || opcode == RDQ_OP_CVTFS ||
        opcode == RDQ_OP_CVTFU;
    return ((opcode == RDQ_OP_MUL || opcode == RDQ_OP_FMA) && format == RDQ_FMT_B128) ||
        (integer_cvt && (format == RDQ_FMT_D64 || format == RDQ_FMT_D128));
  endfunction

  logic last_mul_xcv_q;
  logic [RDQ_CB_DEPTH-1:0] xcv_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_mul_xcv_q <= 1'b0;
    end else if (valid_e1 && (to_decimal(opcode_e1) || to_binary(opcode_e1))) begin
      last_mul_xcv_q <= 1'b1;
    end else if (valid_e1 && mul_class(opcode_e1, format_e1)) begin
      last_mul_xcv_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (obs_is_fire) xcv_entry_q[cb_tail] <= is_xcv;
  end

  wire mul_wait = rst_n && stall_struct && mul_busy;
  wire head_xcv = xcv_entry_q[cb_head];

  covergroup cg_xcv @(posedge clk);
    `RDQ_COV_HIT(cvbd_issued, rst_n && valid_e1 && to_decimal(opcode_e1))
    `RDQ_COV_HIT(cvdb_issued, rst_n && valid_e1 && to_binary(opcode_e1))
    `RDQ_COV_HIT(xcv_behind_mul, mul_wait && is_xcv && !last_mul_xcv_q)
    `RDQ_COV_HIT(mul_behind_xcv, mul_wait && is_mul && !is_xcv && last_mul_xcv_q)
    `RDQ_COV_HIT(xcv_behind_xcv, mul_wait && is_xcv && last_mul_xcv_q)
    `RDQ_COV_HIT(xcv_trap, trap_take && head_xcv)
    `RDQ_COV_HIT(cb_full_behind_xcv, rst_n && cb_full && head_xcv)
  endgroup

  // Results that the exact-run test found exact, with the window ending in a
  // run of zeros or of ones, and results clamped to the destination's range
  wire xcv_result = rst_n && xcv_done;

  covergroup cg_xcv_result @(posedge clk);
    `RDQ_COV_HIT(run_zeros, xcv_result && xcv_run_zeros)
    `RDQ_COV_HIT(run_ones, xcv_result && xcv_run_ones)
    `RDQ_COV_HIT(clamp, xcv_result && xcv_clamp)
  endgroup

  // ==========================================================================
  // Decimal FMA and square root
  // ==========================================================================
  // The rounding attribute is taken at the issue port, where DYN is still
  // visible. The operation that holds the decimal multiplier or the divide
  // engine is noted at IS, where a waiting operation is seen. These nets
  // have no checker port and are reached upward through rdq_top.
  wire [RDQ_RM_W-1:0] issue_rm = rdq_top.issue_rm;
  wire [RDQ_OPC_W-1:0] is_opcode = rdq_top.u_iss.iq_opcode;
  wire [RDQ_FMT_W-1:0] is_format = rdq_top.u_iss.iq_format;
  wire is_dmul = rdq_top.u_iss.dec_dmul;
  wire is_div = rdq_top.u_iss.dec_div;
  wire is_dfma = is_dmul && is_opcode == RDQ_OP_FMA;
  wire is_dsqrt = is_div && is_opcode == RDQ_OP_SQRT && is_format != RDQ_FMT_B128;
  wire dmul_held = rdq_top.u_iss.slot_dmul_busy;
  wire div_held = rdq_top.u_iss.slot_div_busy;

  logic dmul_fma_q;
  logic div_div_q;
  logic div_dsqrt_q;
  logic div_d128_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmul_fma_q  <= 1'b0;
      div_div_q   <= 1'b0;
      div_dsqrt_q <= 1'b0;
      div_d128_q  <= 1'b0;
    end else if (obs_is_fire) begin
      if (is_dmul) dmul_fma_q <= is_dfma;
      if (is_div) begin
        div_div_q   <= is_opcode == RDQ_OP_DIV;
        div_dsqrt_q <= is_dsqrt;
        div_d128_q  <= is_format == RDQ_FMT_D128;
      end
    end
  end

  wire dmul_wait = rst_n && stall_struct && is_dmul && dmul_held;
  wire div_wait = rst_n && stall_struct && is_div && div_held;
  wire dsqrt_early = rst_n && rdq_top.u_iss.iss_early_cm && div_dsqrt_q;

  covergroup cg_dec_class @(posedge clk);
    `RDQ_COV_ATTRS(dfma16, RDQ_OP_FMA, RDQ_FMT_D64)
    `RDQ_COV_ATTRS(dfma34, RDQ_OP_FMA, RDQ_FMT_D128)
    `RDQ_COV_ATTRS(dsqrt16, RDQ_OP_SQRT, RDQ_FMT_D64)
    `RDQ_COV_ATTRS(dsqrt34, RDQ_OP_SQRT, RDQ_FMT_D128)
    `RDQ_COV_HIT(dfma_behind_dmul, dmul_wait && is_dfma && !dmul_fma_q)
    `RDQ_COV_HIT(dmul_behind_dfma, dmul_wait && !is_dfma && dmul_fma_q)
    `RDQ_COV_HIT(dsqrt_behind_div, div_wait && is_dsqrt && div_div_q)
    `RDQ_COV_HIT(div_behind_dsqrt, div_wait && is_opcode == RDQ_OP_DIV && div_dsqrt_q)
    `RDQ_COV_HIT(dsqrt16_early, dsqrt_early && !div_d128_q)
    `RDQ_COV_HIT(dsqrt34_early, dsqrt_early && div_d128_q)
    `RDQ_COV_HIT(dfma_trap, trap_take && dmul_held && dmul_fma_q)
    `RDQ_COV_HIT(dsqrt_trap, trap_take && div_held && div_dsqrt_q)
  endgroup

  // ==========================================================================
  // Reset
  // ==========================================================================
  // rst_n drops between edges, so the state one edge earlier is kept in
  // flops that the reset does not clear. Before the first reset has been
  // released that state is only the simulator's start value, so a reset
  // counts once a reset has been applied and released. These two flags
  // start at 0 on purpose, which only this checker may rely on.
  logic raw_prev_q;
  logic [4:0] busy_prev_q;
  logic run_seen_q;
  always_ff @(posedge clk) begin
    raw_prev_q  <= raw_rst_n;
    busy_prev_q <= {loads_out, bdiv_busy, ddiv_busy, dmul_busy, bmul_busy};
  end

  logic reset_seen_q;
  initial begin
    reset_seen_q = 1'b0;
    run_seen_q   = 1'b0;
  end
  always @(posedge clk) begin
    if (!raw_rst_n) reset_seen_q <= 1'b1;
    if (reset_seen_q && rst_n && raw_rst_n) run_seen_q <= 1'b1;
  end
  wire  reset_fall = run_seen_q && raw_prev_q && !raw_rst_n;

  // First cycle in which issue_ready is high after a reset
  logic fresh_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fresh_q <= 1'b1;
    else if (issue_ready) fresh_q <= 1'b0;
  end
  wire first_accept = rst_n && fresh_q && issue_ready && issue_valid;

  covergroup cg_reset @(posedge clk);
    `RDQ_COV_HIT(bmul_busy, reset_fall && busy_prev_q[0])
    `RDQ_COV_HIT(dmul_busy, reset_fall && busy_prev_q[1])
    `RDQ_COV_HIT(ddiv_busy, reset_fall && busy_prev_q[2])
    `RDQ_COV_HIT(bdiv_busy, reset_fall && busy_prev_q[3])
    `RDQ_COV_HIT(loads_outstanding, reset_fall && busy_prev_q[4])
    `RDQ_COV_HIT(first_cycle_issue, first_accept)
    `RDQ_COV_HIT(first_cycle_load, first_accept && issue_opcode == RDQ_OP_LD)
  endgroup

  // --------------------------------------------------------------------------
  // Instances
  // --------------------------------------------------------------------------
  cg_issue u_cg_issue = new;
  cg_class_d32 u_cg_class_d32 = new;
  cg_class_d64 u_cg_class_d64 = new;
  cg_class_d128 u_cg_class_d128 = new;
  cg_class_b64 u_cg_class_b64 = new;
  cg_class_b128 u_cg_class_b128 = new;
  cg_gap u_cg_gap = new;
  cg_select u_cg_select = new;
  cg_round u_cg_round = new;
  cg_decimal u_cg_decimal = new;
  cg_result u_cg_result = new;
  cg_fma u_cg_fma = new;
  cg_queues u_cg_queues = new;
  cg_trap u_cg_trap = new;
  cg_error u_cg_error = new;
  cg_early u_cg_early = new;
  cg_reset u_cg_reset = new;
  cg_xcv u_cg_xcv = new;
  cg_xcv_result u_cg_xcv_result = new;
  cg_dec_class u_cg_dec_class = new;

endmodule

`undef RDQ_COV_CLASS_BINS
`undef RDQ_COV_BIN_SOURCE
`undef RDQ_COV_DEC_SOURCE
`undef RDQ_COV_FORMATS
`undef RDQ_COV_ARITH
`undef RDQ_COV_DEC
`undef RDQ_COV_WIDE
`undef RDQ_COV_MEM
`undef RDQ_COV_ANY
`undef RDQ_COV_BIN_SRC
`undef RDQ_COV_DEC_SRC
`undef RDQ_COV_ATTRS
`undef RDQ_COV_ROUND
`undef RDQ_COV_HIT
