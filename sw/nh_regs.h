/* Nuthatch-SLS register map and memory records, kept in step with doc/interface.rst */
#ifndef NH_REGS_H
#define NH_REGS_H

#include <stdint.h>

/* Global registers */
#define NH_REG_ID               0x0000u
#define NH_REG_VERSION          0x0004u
#define NH_REG_STATUS           0x0008u
#define NH_REG_WDOG_CTRL        0x0010u
#define NH_REG_WDOG_RD0         0x0014u
#define NH_REG_WDOG_RD1         0x0018u
#define NH_REG_WDOG_OUT         0x001Cu
#define NH_REG_ECC_INJECT       0x0020u
#define NH_REG_IRQ_SUMMARY      0x0024u
#define NH_REG_TD_BASE_LO       0x0040u
#define NH_REG_TD_BASE_HI       0x0044u
#define NH_REG_TD_LAST_ROW      0x0048u
#define NH_REG_TD_CFG           0x004Cu
#define NH_REG_TD_COMMIT        0x0050u
#define NH_REG_TD_VALID_LO      0x0058u
#define NH_REG_TD_VALID_HI      0x005Cu
#define NH_REG_TD_BAD_LO        0x0060u
#define NH_REG_TD_BAD_HI        0x0064u
#define NH_REG_ELOG_COUNT       0x0080u
#define NH_REG_ELOG_OVERFLOW    0x0084u
#define NH_REG_ELOG_POP         0x0088u
#define NH_REG_ELOG_HEAD0       0x0090u
#define NH_REG_ELOG_HEAD1       0x0094u
#define NH_REG_ELOG_HEAD2       0x0098u
#define NH_REG_ELOG_HEAD3       0x009Cu
#define NH_REG_ERR_COUNT(r)     (0x0100u + 4u * (r))
#define NH_REG_ECC_SINGLE(m)    (0x0180u + 8u * (m))
#define NH_REG_ECC_DOUBLE(m)    (0x0184u + 8u * (m))
#define NH_REG_CACHE_HIT(q)     (0x0200u + 8u * (q))
#define NH_REG_CACHE_MISS(q)    (0x0204u + 8u * (q))
#define NH_REG_PF_ROWS          0x0240u
#define NH_REG_PF_SKIPPED       0x0244u
#define NH_REG_PF_ROWS_DROPPED  0x0248u
#define NH_REG_PF_PRESENT       0x024Cu
#define NH_REG_PF_FETCHED       0x0250u
#define NH_REG_PF_DROPPED       0x0254u

#define NH_ID_VALUE             0x4E48534Cu
#define NH_VERSION_VALUE        0x00010300u
#define NH_VERSION_1_0          0x00010000u
#define NH_VERSION_1_1          0x00010100u
#define NH_VERSION_1_2          0x00010200u
#define NH_STATUS_CACHE_READY   (1u << 0)
#define NH_STATUS_PF_BUSY       (1u << 1)
#define NH_WDOG_DEFAULT         4096u
#define NH_WDOG_MIN             64u

/* ECC_INJECT fields */
#define NH_ECC_INJECT(ram, bit, dbl) \
  (((uint32_t)(ram) & 0xFu) | ((dbl) ? (1u << 8) : 0u) | (((uint32_t)(bit) & 0x7FFu) << 16) | (1u << 31))

/* TD_CFG and TD_COMMIT fields */
#define NH_TD_CFG(stride, dim, fmt) \
  (((uint32_t)(stride) & 0xFFFFu) | (((uint32_t)(dim) & 0x3FFu) << 16) | (((uint32_t)(fmt) & 0x7u) << 28))
#define NH_TD_COMMIT_DISABLE    (1u << 31)
#define NH_TD_COMMIT_OK         (1u << 8)

/* ELOG_HEAD fields */
#define NH_ELOG_HEAD1_ROW_BAG   (1u << 22)
#define NH_ELOG_HEAD1_ECC       (1u << 30)
#define NH_ELOG_HEAD1_VALID     (1u << 31)

/* Queue registers, queue q = 0..7 */
#define NH_QUEUE_BASE(q)        (0x1000u + 0x40u * (q))
#define NH_Q_RING_BASE_LO       0x00u
#define NH_Q_RING_BASE_HI       0x04u
#define NH_Q_RING_SIZE          0x08u
#define NH_Q_RING_TAIL          0x0Cu
#define NH_Q_RING_HEAD          0x10u
#define NH_Q_CPL_BASE_LO        0x14u
#define NH_Q_CPL_BASE_HI        0x18u
#define NH_Q_CPL_SIZE           0x1Cu
#define NH_Q_CPL_HEAD           0x20u
#define NH_Q_CPL_TAIL           0x24u
#define NH_Q_WEIGHT             0x28u
#define NH_Q_QCTRL              0x2Cu
#define NH_Q_QSTATUS            0x30u
#define NH_Q_IRQ_EN             0x34u
#define NH_Q_IRQ_STATUS         0x38u
#define NH_Q_CACHE_WAYS         0x3Cu

#define NH_QCTRL_ENABLE         (1u << 0)
#define NH_QCTRL_PAUSE          (1u << 1)
#define NH_QCTRL_ABORT          (1u << 2)
#define NH_QCTRL_RESET          (1u << 3)
#define NH_QSTATUS_ENABLED      (1u << 0)
#define NH_QSTATUS_PAUSED       (1u << 1)
#define NH_QSTATUS_RESETTING    (1u << 2)
#define NH_QSTATUS_BUSY         (1u << 3)
#define NH_QSTATUS_IN_FLIGHT(v) (((v) >> 4) & 0x7u)
#define NH_CACHE_WAYS_ALL       0xFFu

/* Row formats, pooling modes, output formats */
enum nh_row_format {
  NH_FMT_FP32 = 0, NH_FMT_FP16 = 1, NH_FMT_BF16 = 2, NH_FMT_INT8 = 3, NH_FMT_INT4 = 4,
  NH_FMT_FP8_E4M3 = 5, NH_FMT_FP8_E5M2 = 6
};
enum nh_code_width { NH_CODE_8 = 0, NH_CODE_16 = 1, NH_CODE_32 = 2 };
enum nh_pool { NH_POOL_SUM = 0, NH_POOL_WSUM = 1, NH_POOL_MEAN = 2, NH_POOL_MAX = 3 };
enum nh_out_format { NH_OUT_FP32 = 0, NH_OUT_BF16 = 1, NH_OUT_FP16 = 2 };
enum nh_opcode { NH_OP_JOB = 1, NH_OP_INV_RANGE = 2, NH_OP_INV_ALL = 3, NH_OP_PREFETCH = 4, NH_OP_UPDATE = 5 };
enum nh_status { NH_STATUS_OK = 0, NH_STATUS_ERROR = 1, NH_STATUS_REJECTED = 2, NH_STATUS_ABORTED = 3 };

/* RAM numbers for ECC_INJECT, ECC_SINGLE and ECC_DOUBLE */
enum nh_ram {
  NH_RAM_DESC = 0, NH_RAM_ERRLOG = 1, NH_RAM_CSRBUF = 2, NH_RAM_TAG = 3, NH_RAM_LRU = 4,
  NH_RAM_DATA = 5, NH_RAM_ROB = 6, NH_RAM_ACC = 7, NH_RAM_META = 8, NH_RAM_UPD = 9
};

/* Error reasons */
enum nh_reason {
  NH_ERR_NONE = 0, NH_ERR_RING_READ = 1, NH_ERR_RING_TIMEOUT = 2, NH_ERR_BAD_FIELD = 3,
  NH_ERR_TABLE_INVALID = 4, NH_ERR_TABLE_ECC = 5, NH_ERR_CSR_READ = 6, NH_ERR_CSR_TIMEOUT = 7,
  NH_ERR_CSR_ECC = 8, NH_ERR_OFFSET_ORDER = 9, NH_ERR_OFFSET_RANGE = 10, NH_ERR_BAG_TOO_LONG = 11,
  NH_ERR_NO_WEIGHTS = 12, NH_ERR_INDEX_OOR = 13, NH_ERR_INDEX_SKIPPED = 14, NH_ERR_ROW_SLVERR = 15,
  NH_ERR_ROW_DECERR = 16, NH_ERR_ROW_TIMEOUT = 17, NH_ERR_ROB_ECC = 18, NH_ERR_ACC_ECC = 19,
  NH_ERR_CACHE_TAG_ECC = 20, NH_ERR_CACHE_DATA_ECC = 21, NH_ERR_LRU_ECC = 22, NH_ERR_OUT_WRITE = 23,
  NH_ERR_OUT_TIMEOUT = 24, NH_ERR_CPL_WRITE = 25, NH_ERR_ABORTED = 26, NH_ERR_LATE_RESPONSE = 27,
  NH_ERR_META_ECC = 28, NH_ERR_ERRLOG_ECC = 29, NH_ERR_ROWS_BAD = 30, NH_ERR_TABLE_BAD = 31
};

/* Job descriptor, one 64-byte ring entry */
struct nh_job_desc {
  uint32_t control;     /* [3:0] opcode, [13:8] table, [17:16] pool, [19:18] out format,
                           [20] stream, [21] int64, [22] skip, [23] has weights,
                           [24] delta codes, [26:25] code width */
  uint32_t tag_bags;    /* [15:0] job tag, [31:16] bags (row count of a prefetch) */
  uint64_t offsets;     /* also the start address of an invalidate range */
  uint64_t indices;     /* also the end address of an invalidate range and the
                           row list of a prefetch */
  uint64_t weights;
  uint64_t out_base;
  uint32_t out_stride;
  uint32_t reserved11;  /* written as zero */
  uint64_t bases;       /* delta jobs: B unsigned 32-bit bag bases */
  uint32_t reserved[2]; /* written as zero */
};

#define NH_JOB_CONTROL(op, table, pool, out_fmt, stream, idx64, skip, has_weights)             \
  (((uint32_t)(op) & 0xFu) | (((uint32_t)(table) & 0x3Fu) << 8) | (((uint32_t)(pool) & 3u) << 16) | \
   (((uint32_t)(out_fmt) & 3u) << 18) | ((stream) ? (1u << 20) : 0u) | ((idx64) ? (1u << 21) : 0u) | \
   ((skip) ? (1u << 22) : 0u) | ((has_weights) ? (1u << 23) : 0u))

/* Control word of a prefetch; check VERSION first, since 1.1 rejects opcode 4 */
#define NH_PREFETCH_CONTROL(table, idx64) \
  ((uint32_t)NH_OP_PREFETCH | (((uint32_t)(table) & 0x3Fu) << 8) | ((idx64) ? (1u << 21) : 0u))

/* OR into the control word of a delta job; check VERSION first, since 1.0 ignores it */
#define NH_JOB_DELTA(code_width) ((1u << 24) | (((uint32_t)(code_width) & 3u) << 25))

/* UPDATE entry, one 64-byte ring entry; check VERSION first, since 1.2 rejects opcode 5 */
struct nh_update_desc {
  uint32_t control;     /* [3:0] opcode 5, [13:8] trained table, [17:16] pool (sum or weighted
                           sum), [21] int64, [22] skip, [23] has weights, [24] zero */
  uint32_t tag_entries; /* [15:0] job tag, [31:16] entries U */
  uint64_t offsets;     /* U + 1 offsets into contrib */
  uint64_t contrib;     /* gradient row numbers */
  uint64_t weights;     /* one FP32 weight per contribution */
  uint64_t grad;        /* gradient row 0 */
  uint32_t grad_stride; /* [15:0] bytes between gradient rows */
  uint32_t grad_rows;   /* number of gradient rows B */
  uint64_t rows;        /* U row numbers of the trained table */
  uint32_t lr;          /* FP32 learning rate */
  uint32_t eps;         /* FP32 */
};

#define NH_UPDATE_CONTROL(table, pool, idx64, skip, has_weights) \
  NH_JOB_CONTROL(NH_OP_UPDATE, table, pool, 0, 0, idx64, skip, has_weights)

#define NH_CPL_ROW_BAG          (1u << 16)

/* Completion record, 32 bytes */
struct nh_completion {
  uint32_t status;      /* [1:0] status, [7:4] opcode, [12:8] reason, [18:16] queue */
  uint32_t tag;         /* [15:0] job tag */
  uint32_t bags;        /* [15:0] bags output, [31:16] bags poisoned; for an UPDATE
                           entries output and rows not written */
  uint32_t skipped;
  uint64_t index;
  uint32_t bag;         /* [15:0] bag (entry) of the first error, [16] row bag */
  uint32_t reserved;
};

#endif
