# =============================================================================
# defs.py : port encodings and latency classes
# =============================================================================

# -----------------------------------------------------------------------------
# Port field widths
# -----------------------------------------------------------------------------
OPC_W   = 6
FMT_W   = 3
RM_W    = 3
REG_W   = 5
TAG_W   = 8
HOST_W  = 64
DATA_W  = 128
FLAG_W  = 5
CAUSE_W = 4
MTAG_W  = 3
MSIZE_W = 2
ADDR_W  = 64
NREG    = 32

# -----------------------------------------------------------------------------
# Opcodes
# -----------------------------------------------------------------------------
OP_ADD    = 0x00
OP_SUB    = 0x01
OP_CMPQ   = 0x02
OP_CMPS   = 0x03
OP_MIN    = 0x04
OP_MAX    = 0x05
OP_QUANT  = 0x06
OP_SAMEQ  = 0x07
OP_RINT   = 0x08
OP_RINTX  = 0x09
OP_SCALEB = 0x0A
OP_LOGB   = 0x0B
OP_CLASS  = 0x0C
OP_NEG    = 0x0D
OP_ABS    = 0x0E
OP_CPSGN  = 0x0F
OP_MUL    = 0x10
OP_FMA    = 0x11
OP_DIV    = 0x12
OP_SQRT   = 0x13
OP_CVTD32 = 0x14
OP_CVTD64 = 0x15
OP_CVTD128 = 0x16
OP_CVTW   = 0x18
OP_CVTN   = 0x19
OP_CVTSF  = 0x1A
OP_CVTUF  = 0x1B
OP_CVTFS  = 0x1C
OP_CVTFU  = 0x1D
OP_CVTB64 = 0x1E
OP_CVTB128 = 0x1F
OP_MVHL   = 0x20
OP_MVHH   = 0x21
OP_MVRL   = 0x22
OP_MVRH   = 0x23
OP_LD     = 0x28
OP_ST     = 0x29
OP_RDCR   = 0x30
OP_WRCR   = 0x31

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
FMT_D32  = 0
FMT_D64  = 1
FMT_D128 = 2
FMT_B64  = 3
FMT_B128 = 4

# -----------------------------------------------------------------------------
# Rounding attributes
# -----------------------------------------------------------------------------
RM_RNE = 0
RM_RTZ = 1
RM_RUP = 2
RM_RDN = 3
RM_RNA = 4
RM_DYN = 7

# -----------------------------------------------------------------------------
# Flags, bit positions and masks
# -----------------------------------------------------------------------------
FLAG_NX = 0
FLAG_UF = 1
FLAG_OF = 2
FLAG_DZ = 3
FLAG_NV = 4

NX = 1 << FLAG_NX
UF = 1 << FLAG_UF
OF = 1 << FLAG_OF
DZ = 1 << FLAG_DZ
NV = 1 << FLAG_NV

# -----------------------------------------------------------------------------
# Trap causes
# -----------------------------------------------------------------------------
CAUSE_NONE  = 0
CAUSE_NV    = 1
CAUSE_DZ    = 2
CAUSE_OF    = 3
CAUSE_UF    = 4
CAUSE_NX    = 5
CAUSE_ILL   = 6
CAUSE_LDERR = 7
CAUSE_CHK   = 8
CAUSE_PAR   = 9

# -----------------------------------------------------------------------------
# Error detection
# -----------------------------------------------------------------------------
WORD_W = 32
PAR_W  = 4

# Checks, as bits of the CHK mask
CHK_W     = 9
CHK_ADD   = 0
CHK_BMUL  = 1
CHK_BFMA  = 2
CHK_BCVT  = 3
CHK_DMUL  = 4
CHK_DFMA  = 5
CHK_DDIV  = 6
CHK_BDIV  = 7
CHK_STORE = 8

# Parity places, as bits of the PAR mask
PSRC_W     = 4
PSRC_S0    = 0
PSRC_S1    = 1
PSRC_S2    = 2
PSRC_ENTRY = 3

# -----------------------------------------------------------------------------
# Control register fields
# -----------------------------------------------------------------------------
CR_EN_LO = 0
CR_EN_HI = 4
CR_FL_LO = 8
CR_FL_HI = 12
CR_RM_LO = 16
CR_RM_HI = 18

# -----------------------------------------------------------------------------
# Host result codes
# -----------------------------------------------------------------------------
CMP_EQ = 0
CMP_LT = 1
CMP_GT = 2
CMP_UN = 3

CLS_SNAN  = 0
CLS_QNAN  = 1
CLS_NINF  = 2
CLS_NNORM = 3
CLS_NSUB  = 4
CLS_NZERO = 5
CLS_PZERO = 6
CLS_PSUB  = 7
CLS_PNORM = 8
CLS_PINF  = 9

# -----------------------------------------------------------------------------
# Memory request sizes
# -----------------------------------------------------------------------------
MSIZE_4  = 0
MSIZE_8  = 1
MSIZE_16 = 2

# -----------------------------------------------------------------------------
# Latencies, issue to dependent issue
# -----------------------------------------------------------------------------
LAT_PIPE    = 8
LAT_BMUL    = 13
II_BMUL     = 7
LAT_FMA     = 16
LAT_DMUL16  = 24
LAT_DMUL34  = 42
LAT_DCVT    = 13
LAT_DDIV16  = 28
LAT_DDIV34  = 48
LAT_BDIV    = 66
LAT_CVDB    = 42
LAT_CVBD    = 46
LAT_DFMA16  = 28
LAT_DFMA34  = 46
LAT_DSQRT16 = 28
LAT_DSQRT34 = 48
