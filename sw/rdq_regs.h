/* ==========================================================================
 * rdq_regs.h : Rochava-DFPU encodings for software
 * ========================================================================== */

#ifndef RDQ_REGS_H
#define RDQ_REGS_H

#include <stdint.h>

/* --------------------------------------------------------------------------
 * Opcodes
 * -------------------------------------------------------------------------- */

#define RDQ_OP_ADD          UINT8_C(0x00)
#define RDQ_OP_SUB          UINT8_C(0x01)
#define RDQ_OP_CMPQ         UINT8_C(0x02)
#define RDQ_OP_CMPS         UINT8_C(0x03)
#define RDQ_OP_MIN          UINT8_C(0x04)
#define RDQ_OP_MAX          UINT8_C(0x05)
#define RDQ_OP_QUANT        UINT8_C(0x06)
#define RDQ_OP_SAMEQ        UINT8_C(0x07)
#define RDQ_OP_RINT         UINT8_C(0x08)
#define RDQ_OP_RINTX        UINT8_C(0x09)
#define RDQ_OP_SCALEB       UINT8_C(0x0A)
#define RDQ_OP_LOGB         UINT8_C(0x0B)
#define RDQ_OP_CLASS        UINT8_C(0x0C)
#define RDQ_OP_NEG          UINT8_C(0x0D)
#define RDQ_OP_ABS          UINT8_C(0x0E)
#define RDQ_OP_CPSGN        UINT8_C(0x0F)

#define RDQ_OP_MUL          UINT8_C(0x10)
#define RDQ_OP_FMA          UINT8_C(0x11)
#define RDQ_OP_DIV          UINT8_C(0x12)
#define RDQ_OP_SQRT         UINT8_C(0x13)

#define RDQ_OP_CVTW         UINT8_C(0x18)
#define RDQ_OP_CVTN         UINT8_C(0x19)
#define RDQ_OP_CVTSF        UINT8_C(0x1A)
#define RDQ_OP_CVTUF        UINT8_C(0x1B)
#define RDQ_OP_CVTFS        UINT8_C(0x1C)
#define RDQ_OP_CVTFU        UINT8_C(0x1D)
#define RDQ_OP_CVTD32       UINT8_C(0x14)
#define RDQ_OP_CVTD64       UINT8_C(0x15)
#define RDQ_OP_CVTD128      UINT8_C(0x16)
#define RDQ_OP_CVTB64       UINT8_C(0x1E)
#define RDQ_OP_CVTB128      UINT8_C(0x1F)

#define RDQ_OP_MVHL         UINT8_C(0x20)
#define RDQ_OP_MVHH         UINT8_C(0x21)
#define RDQ_OP_MVRL         UINT8_C(0x22)
#define RDQ_OP_MVRH         UINT8_C(0x23)
#define RDQ_OP_LD           UINT8_C(0x28)
#define RDQ_OP_ST           UINT8_C(0x29)
#define RDQ_OP_RDCR         UINT8_C(0x30)
#define RDQ_OP_WRCR         UINT8_C(0x31)

/* --------------------------------------------------------------------------
 * Formats
 * -------------------------------------------------------------------------- */

#define RDQ_FMT_D32         UINT8_C(0)
#define RDQ_FMT_D64         UINT8_C(1)
#define RDQ_FMT_D128        UINT8_C(2)
#define RDQ_FMT_B64         UINT8_C(3)
#define RDQ_FMT_B128        UINT8_C(4)

/* --------------------------------------------------------------------------
 * Rounding attributes
 * -------------------------------------------------------------------------- */

#define RDQ_RM_RNE          UINT8_C(0)
#define RDQ_RM_RTZ          UINT8_C(1)
#define RDQ_RM_RUP          UINT8_C(2)
#define RDQ_RM_RDN          UINT8_C(3)
#define RDQ_RM_RNA          UINT8_C(4)
#define RDQ_RM_DYN          UINT8_C(7)

/* --------------------------------------------------------------------------
 * IEEE flags, bit numbers and masks
 * -------------------------------------------------------------------------- */

#define RDQ_FLAG_NX         0u
#define RDQ_FLAG_UF         1u
#define RDQ_FLAG_OF         2u
#define RDQ_FLAG_DZ         3u
#define RDQ_FLAG_NV         4u

#define RDQ_FLAG_NX_MASK    UINT8_C(0x01)
#define RDQ_FLAG_UF_MASK    UINT8_C(0x02)
#define RDQ_FLAG_OF_MASK    UINT8_C(0x04)
#define RDQ_FLAG_DZ_MASK    UINT8_C(0x08)
#define RDQ_FLAG_NV_MASK    UINT8_C(0x10)
#define RDQ_FLAG_ALL_MASK   UINT8_C(0x1F)

/* --------------------------------------------------------------------------
 * Trap causes
 * -------------------------------------------------------------------------- */

#define RDQ_CAUSE_NONE      UINT8_C(0)
#define RDQ_CAUSE_NV        UINT8_C(1)
#define RDQ_CAUSE_DZ        UINT8_C(2)
#define RDQ_CAUSE_OF        UINT8_C(3)
#define RDQ_CAUSE_UF        UINT8_C(4)
#define RDQ_CAUSE_NX        UINT8_C(5)
#define RDQ_CAUSE_ILL       UINT8_C(6)
#define RDQ_CAUSE_LDERR     UINT8_C(7)
#define RDQ_CAUSE_CHK       UINT8_C(8)
#define RDQ_CAUSE_PAR       UINT8_C(9)

/* --------------------------------------------------------------------------
 * Error reports: retire_host of a CHK and of a PAR trap
 * -------------------------------------------------------------------------- */

#define RDQ_CHK_ADD         0u
#define RDQ_CHK_BMUL        1u
#define RDQ_CHK_BFMA        2u
#define RDQ_CHK_BCVT        3u
#define RDQ_CHK_DMUL        4u
#define RDQ_CHK_DFMA        5u
#define RDQ_CHK_DDIV        6u
#define RDQ_CHK_BDIV        7u
#define RDQ_CHK_STORE       8u
#define RDQ_CHK_ALL_MASK    UINT64_C(0x00000000000001FF)

#define RDQ_PSRC_S0         0u
#define RDQ_PSRC_S1         1u
#define RDQ_PSRC_S2         2u
#define RDQ_PSRC_ENTRY      3u
#define RDQ_PSRC_ALL_MASK   UINT64_C(0x000000000000000F)

/* --------------------------------------------------------------------------
 * Control register
 * -------------------------------------------------------------------------- */

#define RDQ_CR_EN_SHIFT     0u
#define RDQ_CR_EN_MASK      UINT64_C(0x000000000000001F)
#define RDQ_CR_FL_SHIFT     8u
#define RDQ_CR_FL_MASK      UINT64_C(0x0000000000001F00)
#define RDQ_CR_RM_SHIFT     16u
#define RDQ_CR_RM_MASK      UINT64_C(0x0000000000070000)

#define RDQ_CR_EN(cr)       ((uint8_t)(((uint64_t)(cr) & RDQ_CR_EN_MASK) >> RDQ_CR_EN_SHIFT))
#define RDQ_CR_FL(cr)       ((uint8_t)(((uint64_t)(cr) & RDQ_CR_FL_MASK) >> RDQ_CR_FL_SHIFT))
#define RDQ_CR_RM(cr)       ((uint8_t)(((uint64_t)(cr) & RDQ_CR_RM_MASK) >> RDQ_CR_RM_SHIFT))

#define RDQ_CR_MAKE(en, fl, rm)                                              \
    ((((uint64_t)(en) << RDQ_CR_EN_SHIFT) & RDQ_CR_EN_MASK) |                \
     (((uint64_t)(fl) << RDQ_CR_FL_SHIFT) & RDQ_CR_FL_MASK) |                \
     (((uint64_t)(rm) << RDQ_CR_RM_SHIFT) & RDQ_CR_RM_MASK))

/* --------------------------------------------------------------------------
 * Compare codes, retire host data bits 1:0
 * -------------------------------------------------------------------------- */

#define RDQ_CMP_EQ          UINT8_C(0)
#define RDQ_CMP_LT          UINT8_C(1)
#define RDQ_CMP_GT          UINT8_C(2)
#define RDQ_CMP_UN          UINT8_C(3)

/* --------------------------------------------------------------------------
 * Class codes, retire host data bits 3:0
 * -------------------------------------------------------------------------- */

#define RDQ_CLS_SNAN        UINT8_C(0)
#define RDQ_CLS_QNAN        UINT8_C(1)
#define RDQ_CLS_NINF        UINT8_C(2)
#define RDQ_CLS_NNORM       UINT8_C(3)
#define RDQ_CLS_NSUB        UINT8_C(4)
#define RDQ_CLS_NZERO       UINT8_C(5)
#define RDQ_CLS_PZERO       UINT8_C(6)
#define RDQ_CLS_PSUB        UINT8_C(7)
#define RDQ_CLS_PNORM       UINT8_C(8)
#define RDQ_CLS_PINF        UINT8_C(9)

/* --------------------------------------------------------------------------
 * Memory request sizes
 * -------------------------------------------------------------------------- */

#define RDQ_MSIZE_4         UINT8_C(0)
#define RDQ_MSIZE_8         UINT8_C(1)
#define RDQ_MSIZE_16        UINT8_C(2)

/* --------------------------------------------------------------------------
 * Integer conversion results on invalid
 * -------------------------------------------------------------------------- */

#define RDQ_CVTFS_NAN_POS   UINT64_C(0x7FFFFFFFFFFFFFFF)
#define RDQ_CVTFS_NEG       UINT64_C(0x8000000000000000)
#define RDQ_CVTFU_NAN_POS   UINT64_C(0xFFFFFFFFFFFFFFFF)
#define RDQ_CVTFU_NEG       UINT64_C(0x0000000000000000)

#endif /* RDQ_REGS_H */
