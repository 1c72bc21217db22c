// ============================================================================
// rdq_iss_dec.v : opcode decode and legality at issue
// ============================================================================

module rdq_iss_dec (
    dec_opcode,
    dec_format,
    dec_rm,
    dec_host_rm,
    cr_rm,
    dec_trap_ill,
    dec_arith,
    dec_pass,
    dec_write_reg,
    dec_host_result,
    dec_use_src0,
    dec_use_src1,
    dec_use_src2,
    dec_dst_as_src0,
    dec_rdcr,
    dec_wrcr,
    dec_mul,
    dec_mul_k,
    dec_rm_resolved
);

  `include "rdq_defs.vh"

  localparam integer DEC_K_W = 6;
  localparam integer DEC_FMT_SETS = 8;

  // Legal format sets, one bit per format code
  localparam [DEC_FMT_SETS-1:0] DEC_FMTS_NONE = 8'b0000_0000;
  localparam [DEC_FMT_SETS-1:0] DEC_FMTS_ANY = 8'b1111_1111;
  localparam [DEC_FMT_SETS-1:0] DEC_FMTS_ARITH = 8'b0001_0110;
  localparam [DEC_FMT_SETS-1:0] DEC_FMTS_DEC = 8'b0000_0110;
  localparam [DEC_FMT_SETS-1:0] DEC_FMTS_B128 = 8'b0001_0000;
  localparam [DEC_FMT_SETS-1:0] DEC_FMTS_WIDEN = 8'b0000_1011;
  localparam [DEC_FMT_SETS-1:0] DEC_FMTS_MEM = 8'b0001_1111;

  input wire [RDQ_OPC_W-1:0] dec_opcode;
  input wire [RDQ_FMT_W-1:0] dec_format;
  input wire [RDQ_RM_W-1:0] dec_rm;
  input wire [RDQ_RM_W-1:0] dec_host_rm;
  input wire [RDQ_RM_W-1:0] cr_rm;

  output wire dec_trap_ill;
  output wire dec_arith;
  output wire dec_pass;
  output wire dec_write_reg;
  output wire dec_host_result;
  output wire dec_use_src0;
  output wire dec_use_src1;
  output wire dec_use_src2;
  output wire dec_dst_as_src0;
  output wire dec_rdcr;
  output wire dec_wrcr;
  output wire dec_mul;
  output reg [DEC_K_W-1:0] dec_mul_k;
  output wire [RDQ_RM_W-1:0] dec_rm_resolved;

  // --------------------------------------------------------------------------
  // Opcode table
  // --------------------------------------------------------------------------
  reg [DEC_FMT_SETS-1:0] dec_formats;
  reg                    dec_built;

  always @(*) begin
    dec_formats = DEC_FMTS_NONE;
    dec_built   = 1'b0;
    case (dec_opcode)
      RDQ_OP_ADD, RDQ_OP_SUB: begin
        dec_formats = DEC_FMTS_ARITH;
        dec_built   = 1'b1;
      end
      RDQ_OP_CMPQ, RDQ_OP_CMPS, RDQ_OP_MIN, RDQ_OP_MAX, RDQ_OP_RINT, RDQ_OP_RINTX,
      RDQ_OP_CLASS, RDQ_OP_NEG, RDQ_OP_ABS, RDQ_OP_CPSGN, RDQ_OP_MUL, RDQ_OP_DIV,
      RDQ_OP_CVTN, RDQ_OP_CVTSF, RDQ_OP_CVTUF, RDQ_OP_CVTFS, RDQ_OP_CVTFU: begin
        dec_formats = DEC_FMTS_ARITH;
      end
      RDQ_OP_QUANT, RDQ_OP_SAMEQ, RDQ_OP_SCALEB, RDQ_OP_LOGB: begin
        dec_formats = DEC_FMTS_DEC;
      end
      RDQ_OP_FMA, RDQ_OP_SQRT: begin
        dec_formats = DEC_FMTS_B128;
      end
      RDQ_OP_CVTW: begin
        dec_formats = DEC_FMTS_WIDEN;
      end
      RDQ_OP_LD, RDQ_OP_ST: begin
        dec_formats = DEC_FMTS_MEM;
      end
      RDQ_OP_MVHL, RDQ_OP_MVHH, RDQ_OP_MVRL, RDQ_OP_MVRH, RDQ_OP_RDCR, RDQ_OP_WRCR: begin
        dec_formats = DEC_FMTS_ANY;
        dec_built   = 1'b1;
      end
      default: begin
        dec_formats = DEC_FMTS_NONE;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Legality
  // --------------------------------------------------------------------------
  wire dec_format_ok = dec_formats[dec_format];
  wire dec_rm_ok = (dec_rm <= RDQ_RM_RNA) || (dec_rm == RDQ_RM_DYN);
  wire dec_cr_rm_ok = (dec_host_rm <= RDQ_RM_RNA);
  wire dec_is_wrcr = (dec_opcode == RDQ_OP_WRCR);

  wire dec_illegal = !dec_format_ok || !dec_rm_ok || (dec_is_wrcr && !dec_cr_rm_ok);

  // Legal operations whose units are not in the design yet trap as illegal.
  wire dec_not_built = !dec_illegal && !dec_built;

  assign dec_trap_ill = dec_illegal || dec_not_built;

  // --------------------------------------------------------------------------
  // Operation class
  // --------------------------------------------------------------------------
  wire dec_ok = !dec_trap_ill;
  wire dec_add = (dec_opcode == RDQ_OP_ADD) || (dec_opcode == RDQ_OP_SUB);
  wire dec_mvh = (dec_opcode == RDQ_OP_MVHL) || (dec_opcode == RDQ_OP_MVHH);
  wire dec_mvr = (dec_opcode == RDQ_OP_MVRL) || (dec_opcode == RDQ_OP_MVRH);

  assign dec_arith       = dec_ok && dec_add;
  assign dec_pass        = dec_ok && (dec_mvh || dec_mvr || dec_rdcr || dec_wrcr);
  assign dec_write_reg   = dec_ok && (dec_add || dec_mvh);
  assign dec_host_result = dec_ok && dec_mvr;
  assign dec_use_src0    = dec_ok && (dec_add || dec_mvr);
  assign dec_use_src1    = dec_ok && dec_add;
  assign dec_use_src2    = 1'b0;
  assign dec_dst_as_src0 = dec_ok && dec_mvh;
  assign dec_rdcr        = dec_ok && (dec_opcode == RDQ_OP_RDCR);
  assign dec_wrcr        = dec_ok && dec_is_wrcr;

  // --------------------------------------------------------------------------
  // Multiplier class and E4 offset
  // --------------------------------------------------------------------------
  reg dec_mul_any;

  always @(*) begin
    dec_mul_any = 1'b1;
    dec_mul_k   = RDQ_K_BMUL[DEC_K_W-1:0];
    case (dec_opcode)
      RDQ_OP_MUL: begin
        if (dec_format == RDQ_FMT_D64) begin
          dec_mul_k = RDQ_K_DMUL16[DEC_K_W-1:0];
        end else if (dec_format == RDQ_FMT_D128) begin
          dec_mul_k = RDQ_K_DMUL34[DEC_K_W-1:0];
        end
      end
      RDQ_OP_FMA: begin
        dec_mul_k = RDQ_K_FMA[DEC_K_W-1:0];
      end
      RDQ_OP_CVTSF, RDQ_OP_CVTUF, RDQ_OP_CVTFS, RDQ_OP_CVTFU: begin
        dec_mul_any = (dec_format != RDQ_FMT_B128);
        dec_mul_k   = RDQ_K_DCVT[DEC_K_W-1:0];
      end
      default: begin
        dec_mul_any = 1'b0;
      end
    endcase
  end

  assign dec_mul         = dec_ok && dec_mul_any;

  // --------------------------------------------------------------------------
  // Rounding attribute
  // --------------------------------------------------------------------------
  assign dec_rm_resolved = (dec_rm == RDQ_RM_DYN) ? cr_rm : dec_rm;

endmodule
