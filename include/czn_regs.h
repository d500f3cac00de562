/* Chaozhou-NPU registers, descriptors and completion records for software */
#ifndef CZN_REGS_H
#define CZN_REGS_H

#include <stdint.h>

/* Global registers */
#define CZN_REG_ID              0x0000u
#define CZN_REG_VERSION         0x0004u
#define CZN_REG_BUILD           0x0008u
#define CZN_REG_STATUS          0x0010u
#define CZN_REG_IRQ_STATUS      0x0020u
#define CZN_REG_IRQ_ENABLE      0x0024u
#define CZN_REG_PERF_CYCLES_LO  0x0030u
#define CZN_REG_PERF_CYCLES_HI  0x0034u
#define CZN_REG_PERF_BUSY_LO    0x0038u
#define CZN_REG_PERF_BUSY_HI    0x003Cu
#define CZN_REG_PERF_MACS_LO    0x0040u
#define CZN_REG_PERF_MACS_HI    0x0044u
#define CZN_REG_PERF_CTRL       0x0048u
#define CZN_REG_PWR_STATUS      0x0050u
#define CZN_REG_SEM(s)          (0x0080u + 4u * (uint32_t)(s))

#define CZN_ID_VALUE            0x435A4E31u
#define CZN_VERSION_VALUE       0x00010000u

/* BUILD fields */
#define CZN_BUILD_GRID(v)       ((v) & 0xFFu)
#define CZN_BUILD_BANKS(v)      (((v) >> 8) & 0xFFu)
#define CZN_BUILD_AXI_64(v)     (((v) >> 16) & 0xFFu)
#define CZN_BUILD_SPM_16K(v)    (((v) >> 24) & 0xFFu)

/* STATUS fields */
#define CZN_STATUS_RING_HALTED(r)  (1u << (r))
#define CZN_STATUS_RING_BUSY(r)    (1u << (4 + (r)))
#define CZN_STATUS_ENGINE_BUSY(e)  (1u << (8 + (e)))
#define CZN_STATUS_IDLE            (1u << 16)

/* IRQ_STATUS and IRQ_ENABLE fields, write 1 to clear a status bit */
#define CZN_IRQ_DONE(r)         (1u << (r))
#define CZN_IRQ_ERROR(r)        (1u << (4 + (r)))

#define CZN_PERF_CTRL_CLEAR     1u

/* PWR_STATUS fields */
#define CZN_PWR_STOPPED         (1u << 0)
#define CZN_PWR_DENIED          (1u << 1)
#define CZN_PWR_CLOCK_ENABLE(u) (1u << (8 + (u)))

/* Ring registers */
#define CZN_RINGS               4u
#define CZN_REG_RING(r, off)    (0x0100u + 0x40u * (uint32_t)(r) + (off))
#define CZN_RING_BASE_LO        0x00u
#define CZN_RING_BASE_HI        0x04u
#define CZN_RING_SIZE           0x08u
#define CZN_RING_HEAD           0x0Cu
#define CZN_RING_TAIL           0x10u
#define CZN_RING_CQ_BASE_LO     0x14u
#define CZN_RING_CQ_BASE_HI     0x18u
#define CZN_RING_CQ_HEAD        0x1Cu
#define CZN_RING_CQ_TAIL        0x20u
#define CZN_RING_CTRL           0x24u
#define CZN_RING_STATUS         0x28u
#define CZN_RING_ERROR          0x2Cu

/* RING_CTRL actions, one per write; resume carries the error count read from RING_STATUS */
#define CZN_RING_CTRL_HALT            (1u << 0)
#define CZN_RING_CTRL_RESUME(count)   ((1u << 1) | (((uint32_t)(count) & 0xFFu) << 8))
#define CZN_RING_CTRL_ABORT           (1u << 2)

/* RING_STATUS and RING_ERROR fields */
#define CZN_RING_STATUS_HALTED        (1u << 0)
#define CZN_RING_STATUS_ABORTING      (1u << 1)
#define CZN_RING_STATUS_EMPTY         (1u << 2)
#define CZN_RING_STATUS_ERRORS(v)     (((v) >> 8) & 0xFFu)
#define CZN_RING_ERROR_INDEX(v)       ((v) & 0xFFFFu)
#define CZN_RING_ERROR_STATUS(v)      (((v) >> 16) & 0xFFu)

/* Engines, in STATUS order */
enum czn_engine {
  CZN_ENGINE_LOAD = 0,
  CZN_ENGINE_STORE = 1,
  CZN_ENGINE_GEMM = 2,
  CZN_ENGINE_QUANT = 3,
  CZN_ENGINE_VECTOR = 4
};

/* Clock-gated units, in PWR_STATUS order, for CZN_PWR_CLOCK_ENABLE() */
enum czn_gated_unit {
  CZN_UNIT_DMA = 0,
  CZN_UNIT_SPM = 1,
  CZN_UNIT_MATRIX = 2,
  CZN_UNIT_QUANT = 3,
  CZN_UNIT_VECTOR = 4
};

/* Descriptor opcodes */
enum czn_opcode {
  CZN_OP_LOAD = 1,
  CZN_OP_STORE = 2,
  CZN_OP_GEMM = 3,
  CZN_OP_QUANT = 4,
  CZN_OP_VECTOR = 5,
  CZN_OP_SYNC = 6,
  CZN_OP_FENCE = 7
};

/* Completion status */
enum czn_status {
  CZN_STATUS_OK = 0x00,
  CZN_STATUS_INVALID = 0x01,
  CZN_STATUS_SLVERR = 0x02,
  CZN_STATUS_DECERR = 0x03,
  CZN_STATUS_FETCH_SLVERR = 0x04,
  CZN_STATUS_FETCH_DECERR = 0x05,
  CZN_STATUS_SEM_OVERFLOW = 0x06,
  CZN_STATUS_VPU_FAULT = 0x07,
  CZN_STATUS_ABORTED = 0x08,
  CZN_STATUS_CQ_SLVERR = 0x09,
  CZN_STATUS_CQ_DECERR = 0x0A
};

/* MX element formats */
enum czn_format {
  CZN_FMT_E4M3 = 0,
  CZN_FMT_E5M2 = 1,
  CZN_FMT_E2M3 = 2,
  CZN_FMT_E3M2 = 3,
  CZN_FMT_E2M1 = 4,
  CZN_FMT_INT8 = 5
};

/* DMA packing modes */
enum czn_pack {
  CZN_PACK_NONE = 0,
  CZN_PACK_FP6 = 1,
  CZN_PACK_FP4 = 2
};

/* A descriptor is eight little-endian 64-bit words. Each field below is given as
 * word, lowest bit and width, for use with czn_desc_set(). */
typedef struct {
  uint64_t word[8];
} czn_desc_t;

#define CZN_FIELD(word, lsb, bits) (word), (lsb), (bits)

static inline void czn_desc_set(czn_desc_t *desc, unsigned word, unsigned lsb, unsigned bits,
                                uint64_t value) {
  uint64_t mask = (bits == 64u) ? ~0ull : ((1ull << bits) - 1u);
  desc->word[word] = (desc->word[word] & ~(mask << lsb)) | ((value & mask) << lsb);
}

/* Words 0 and 1 */
#define CZN_DESC_OPCODE           CZN_FIELD(0, 0, 4)
#define CZN_DESC_IRQ              CZN_FIELD(0, 8, 1)
#define CZN_DESC_WAIT0            CZN_FIELD(1, 0, 16)
#define CZN_DESC_WAIT1            CZN_FIELD(1, 16, 16)
#define CZN_DESC_SIGNAL0          CZN_FIELD(1, 32, 16)
#define CZN_DESC_SIGNAL1          CZN_FIELD(1, 48, 16)

/* One semaphore reference: enable, semaphore and count */
#define CZN_SEM_REF(sem, count)   (0x8000u | (((uint32_t)(sem) & 0xFu) << 8) | ((uint32_t)(count) & 0xFFu))

/* LOAD and STORE */
#define CZN_DMA_DRAM_ADDR         CZN_FIELD(2, 0, 40)
#define CZN_DMA_DRAM_BIT_OFFSET   CZN_FIELD(2, 40, 3)
#define CZN_DMA_PACK              CZN_FIELD(2, 48, 2)
#define CZN_DMA_TRANSPOSE         CZN_FIELD(2, 50, 1)
#define CZN_DMA_ELEM_SIZE_LOG2    CZN_FIELD(2, 51, 2)
#define CZN_DMA_SPM_ADDR          CZN_FIELD(3, 0, 24)
#define CZN_DMA_ROW_LEN           CZN_FIELD(3, 24, 24)
#define CZN_DMA_COUNT1            CZN_FIELD(4, 0, 16)
#define CZN_DMA_COUNT2            CZN_FIELD(4, 16, 16)
#define CZN_DMA_COUNT3            CZN_FIELD(4, 32, 16)
#define CZN_DMA_DRAM_STRIDE1      CZN_FIELD(5, 0, 32)
#define CZN_DMA_DRAM_STRIDE2      CZN_FIELD(5, 32, 32)
#define CZN_DMA_DRAM_STRIDE3      CZN_FIELD(6, 0, 32)
#define CZN_DMA_SPM_STRIDE1       CZN_FIELD(6, 32, 24)
#define CZN_DMA_SPM_STRIDE2       CZN_FIELD(7, 0, 24)
#define CZN_DMA_SPM_STRIDE3       CZN_FIELD(7, 24, 24)

/* GEMM */
#define CZN_GEMM_A_ADDR           CZN_FIELD(2, 0, 24)
#define CZN_GEMM_A_STRIDE         CZN_FIELD(2, 24, 24)
#define CZN_GEMM_M                CZN_FIELD(2, 48, 16)
#define CZN_GEMM_B_ADDR           CZN_FIELD(3, 0, 24)
#define CZN_GEMM_B_STRIDE         CZN_FIELD(3, 24, 24)
#define CZN_GEMM_N                CZN_FIELD(3, 48, 16)
#define CZN_GEMM_A_SCALE_ADDR     CZN_FIELD(4, 0, 24)
#define CZN_GEMM_A_SCALE_STRIDE   CZN_FIELD(4, 24, 24)
#define CZN_GEMM_K                CZN_FIELD(4, 48, 16)
#define CZN_GEMM_B_SCALE_ADDR     CZN_FIELD(5, 0, 24)
#define CZN_GEMM_B_SCALE_STRIDE   CZN_FIELD(5, 24, 24)
#define CZN_GEMM_FMT_A            CZN_FIELD(5, 48, 3)
#define CZN_GEMM_FMT_B            CZN_FIELD(5, 51, 3)
#define CZN_GEMM_OUT_BF16         CZN_FIELD(5, 54, 1)
#define CZN_GEMM_BIAS_EN          CZN_FIELD(5, 55, 1)
#define CZN_GEMM_C_ADDR           CZN_FIELD(6, 0, 24)
#define CZN_GEMM_C_STRIDE         CZN_FIELD(6, 24, 24)
#define CZN_GEMM_BIAS_ADDR        CZN_FIELD(7, 0, 24)
#define CZN_GEMM_SPARSE           CZN_FIELD(5, 56, 1)
#define CZN_GEMM_META_ADDR        CZN_FIELD(7, 24, 24)
#define CZN_GEMM_META_STRIDE      CZN_FIELD(7, 48, 16)

/* QUANT */
#define CZN_QUANT_SRC_ADDR        CZN_FIELD(2, 0, 24)
#define CZN_QUANT_SRC_STRIDE      CZN_FIELD(2, 24, 24)
#define CZN_QUANT_M               CZN_FIELD(2, 48, 16)
#define CZN_QUANT_ROW_ADDR        CZN_FIELD(3, 0, 24)
#define CZN_QUANT_ROW_STRIDE      CZN_FIELD(3, 24, 24)
#define CZN_QUANT_N               CZN_FIELD(3, 48, 16)
#define CZN_QUANT_ROW_SCALE_ADDR  CZN_FIELD(4, 0, 24)
#define CZN_QUANT_ROW_SCALE_STRIDE CZN_FIELD(4, 24, 24)
#define CZN_QUANT_SRC_BF16        CZN_FIELD(4, 48, 1)
#define CZN_QUANT_FMT             CZN_FIELD(4, 49, 3)
#define CZN_QUANT_ROW_EN          CZN_FIELD(4, 52, 1)
#define CZN_QUANT_COL_EN          CZN_FIELD(4, 53, 1)
#define CZN_QUANT_COL_ADDR        CZN_FIELD(5, 0, 24)
#define CZN_QUANT_COL_STRIDE      CZN_FIELD(5, 24, 24)
#define CZN_QUANT_COL_SCALE_ADDR  CZN_FIELD(6, 0, 24)
#define CZN_QUANT_COL_SCALE_STRIDE CZN_FIELD(6, 24, 24)
#define CZN_QUANT_PRUNE           CZN_FIELD(4, 54, 1)
#define CZN_QUANT_META_ADDR       CZN_FIELD(7, 0, 24)
#define CZN_QUANT_META_STRIDE     CZN_FIELD(7, 24, 16)

/* Metadata strides of GEMM and QUANT count units of this many bytes */
#define CZN_META_STRIDE_UNIT      128u

/* VECTOR */
#define CZN_VECTOR_LOAD           CZN_FIELD(2, 0, 1)
#define CZN_VECTOR_PM_ADDR        CZN_FIELD(2, 16, 10)
#define CZN_VECTOR_COUNT          CZN_FIELD(2, 32, 16)
#define CZN_VECTOR_UCODE_ADDR     CZN_FIELD(3, 0, 24)
#define CZN_VECTOR_PARAM(i)       CZN_FIELD(4 + (i) / 2, 32 * ((i) % 2), 32)

/* Completion record, one little-endian 64-bit word */
#define CZN_CQ_INDEX(rec)         ((uint32_t)((rec) & 0xFFFFu))
#define CZN_CQ_STATUS(rec)        ((uint32_t)(((rec) >> 16) & 0xFFu))
#define CZN_CQ_RING(rec)          ((uint32_t)(((rec) >> 24) & 0x3u))
#define CZN_CQ_SEQ(rec)           ((uint32_t)((rec) >> 32))

/* Scratchpad map */
#define CZN_SPM_ELEMENTS          0x000000u
#define CZN_SPM_SCALES            0x100000u

#endif
