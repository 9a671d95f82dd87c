#ifndef CEL_REGS_H
#define CEL_REGS_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
#define CEL_STATIC_ASSERT static_assert
#else
#define CEL_STATIC_ASSERT _Static_assert
#endif

/* global registers */
#define CEL_ID                    0x000u
#define CEL_BUILD                 0x004u
#define CEL_CTRL                  0x008u
#define CEL_STATUS                0x00Cu
#define CEL_IRQ_STATUS            0x010u
#define CEL_IRQ_ENABLE            0x014u
#define CEL_ABORT_TAG             0x018u
#define CEL_ABORT_CHAN            0x01Cu
#define CEL_FLUSH                 0x020u
#define CEL_CHAN_RESET            0x024u
#define CEL_TIMEOUT_PRESCALE      0x028u
#define CEL_TIMEOUT_HOST          0x02Cu
#define CEL_TIMEOUT_GC            0x030u
#define CEL_GC_GUARD              0x034u
#define CEL_CHAN_CREDITS          0x038u

#define CEL_ID_VALUE              0x43454C31u

/* BUILD */
#define CEL_BUILD_LOG2_Z_SHIFT    0
#define CEL_BUILD_LOG2_Z_MASK     0x0000000Fu
#define CEL_BUILD_T1_SHIFT        4
#define CEL_BUILD_T1_MASK         0x000000F0u
#define CEL_BUILD_CHANNELS_SHIFT  8
#define CEL_BUILD_CHANNELS_MASK   0x00000F00u
#define CEL_BUILD_LOG2_AXI_SHIFT  12
#define CEL_BUILD_LOG2_AXI_MASK   0x0000F000u
#define CEL_BUILD_FRAMES_SHIFT    16
#define CEL_BUILD_FRAMES_MASK     0x000F0000u
#define CEL_BUILD_LOG2_JOBS_SHIFT 20
#define CEL_BUILD_LOG2_JOBS_MASK  0x00F00000u
#define CEL_BUILD_LOG2_HARD_SHIFT 24
#define CEL_BUILD_LOG2_HARD_MASK  0x0F000000u
#define CEL_BUILD_LOG2_RECOVERY_SHIFT 28
#define CEL_BUILD_LOG2_RECOVERY_MASK 0xF0000000u

/* CTRL */
#define CEL_CTRL_HOST_EN          (1u << 0)
#define CEL_CTRL_GC_EN            (1u << 1)
#define CEL_CTRL_CPL_EN           (1u << 2)

/* STATUS */
#define CEL_STATUS_HOST_HALTED    (1u << 0)
#define CEL_STATUS_GC_HALTED      (1u << 1)
#define CEL_STATUS_CPL_HALTED     (1u << 2)
#define CEL_STATUS_IDLE           (1u << 3)
#define CEL_STATUS_ACTIVE_SHIFT   16
#define CEL_STATUS_ACTIVE_MASK    0x01FF0000u

/* IRQ_STATUS and IRQ_ENABLE */
#define CEL_IRQ_CPL_POSTED        (1u << 0)
#define CEL_IRQ_HOST_FATAL        (1u << 1)
#define CEL_IRQ_GC_FATAL          (1u << 2)
#define CEL_IRQ_CPL_FATAL         (1u << 3)
#define CEL_IRQ_CODE_REFUSED      (1u << 4)
#define CEL_IRQ_ECC_CORRECTED     (1u << 5)
#define CEL_IRQ_ECC_UNCORRECTABLE (1u << 6)
#define CEL_IRQ_MISCORRECTION     (1u << 7)
#define CEL_IRQ_LOG_NOT_EMPTY     (1u << 8)
#define CEL_IRQ_LOG_OVERFLOW      (1u << 9)
#define CEL_IRQ_ALL               0x000003FFu

/* command registers */
#define CEL_ABORT_TAG_MASK        0x0000FFFFu
#define CEL_FLUSH_ALL             (1u << 0)

#define CEL_TIMEOUT_MASK          0x0000FFFFu
#define CEL_GC_GUARD_MASK         0x000000FFu
#define CEL_CHAN_CREDITS_MASK     0x0000003Fu
#define CEL_CHAN_CREDITS_MIN      1u
#define CEL_CHAN_CREDITS_MAX      63u

/* rings */
#define CEL_HSQ_BASE_LO           0x100u
#define CEL_HSQ_BASE_HI           0x104u
#define CEL_HSQ_SIZE              0x108u
#define CEL_HSQ_TAIL              0x10Cu
#define CEL_HSQ_HEAD              0x110u
#define CEL_GSQ_BASE_LO           0x120u
#define CEL_GSQ_BASE_HI           0x124u
#define CEL_GSQ_SIZE              0x128u
#define CEL_GSQ_TAIL              0x12Cu
#define CEL_GSQ_HEAD              0x130u
#define CEL_CQ_BASE_LO            0x140u
#define CEL_CQ_BASE_HI            0x144u
#define CEL_CQ_SIZE               0x148u
#define CEL_CQ_HEAD               0x14Cu
#define CEL_CQ_TAIL               0x150u

#define CEL_SQ_BASE_LO_MASK       0xFFFFFFC0u
#define CEL_CQ_BASE_LO_MASK       0xFFFFFFF0u
#define CEL_RING_SIZE_MASK        0x0000000Fu
#define CEL_RING_LOG2_MIN         2u
#define CEL_RING_LOG2_MAX         12u
#define CEL_RING_INDEX_MASK       0x00000FFFu

/* decode and recovery */
#define CEL_T1_CTRL               0x200u
#define CEL_T1_ITER_CAP           0x204u
#define CEL_T1_SEED               0x208u
#define CEL_T2_CTRL               0x20Cu
#define CEL_ERASED_THRESHOLD      0x210u
#define CEL_SKIP_THRESHOLD        0x214u
#define CEL_LADDER                0x218u
#define CEL_TRACKER               0x21Cu
#define CEL_TRACKER_STEP(i)       (0x220u + 4u * (i))   /* i = 0 to 2 */
#define CEL_HARD_SHARE            0x22Cu

#define CEL_T1_CTRL_K_SHIFT       0
#define CEL_T1_CTRL_K_MASK        0x00000007u
#define CEL_T1_CTRL_BETA_SHIFT    4
#define CEL_T1_CTRL_BETA_MASK     0x00000030u
#define CEL_T1_CTRL_NDS_SHIFT     8
#define CEL_T1_CTRL_NDS_MASK      0x00000700u
#define CEL_T1_ITER_CAP_MASK      0x000000FFu

#define CEL_T2_CTRL_ITER_SHIFT    0
#define CEL_T2_CTRL_ITER_MASK     0x000000FFu
#define CEL_T2_CTRL_M_SHIFT       8
#define CEL_T2_CTRL_M_MASK        0x00000300u
#define CEL_T2_CTRL_NORM_SHIFT    12
#define CEL_T2_CTRL_NORM_MASK     0x0000F000u

#define CEL_THRESHOLD_MASK        0x0000FFFFu
/* tier-2 wait limit, 1 to the hard-read slot count of the build */
#define CEL_SKIP_T2_WAIT_SHIFT    16
#define CEL_SKIP_T2_WAIT_MASK     0x001F0000u
#define CEL_SKIP_T2_WAIT_MIN      1u

#define CEL_LADDER_RETRIES_SHIFT  0
#define CEL_LADDER_RETRIES_MASK   0x0000000Fu
#define CEL_LADDER_SOFT_SHIFT     4
#define CEL_LADDER_SOFT_MASK      0x00000030u
#define CEL_LADDER_FLIGHT_SHIFT   8
#define CEL_LADDER_FLIGHT_MASK    0x00000F00u
#define CEL_LADDER_SHARE_SHIFT    12
#define CEL_LADDER_SHARE_MASK     0x0000F000u

/* hard-read slots per channel, 1 to the hard-read slot count of the build, which is the reset */
#define CEL_HARD_SHARE_MASK       0x0000001Fu
#define CEL_HARD_SHARE_MIN        1u

#define CEL_TRACKER_THRESHOLD_MASK 0x0000FFFFu
#define CEL_TRACKER_ENABLE        (1u << 16)
#define CEL_TRACKER_CORR_SHIFT_SHIFT 17
#define CEL_TRACKER_CORR_SHIFT_MASK 0x000E0000u
#define CEL_TRACKER_ONES_SHIFT_SHIFT 20
#define CEL_TRACKER_ONES_SHIFT_MASK 0x00F00000u
#define CEL_TRACKER_ONES_ENABLE   (1u << 24)
#define CEL_TRACKER_MAX_STEP_SHIFT 25
#define CEL_TRACKER_MAX_STEP_MASK 0x0E000000u
#define CEL_TRACKER_RESET         0x0F440040u

/* TRACKER_STEP(i) holds the thresholds of steps 2i + 2 and 2i + 3 */
#define CEL_TRACKER_STEP_LOW_MASK 0x0000FFFFu
#define CEL_TRACKER_STEP_HIGH_SHIFT 16
#define CEL_TRACKER_STEP_HIGH_MASK 0xFFFF0000u
#define CEL_TRACKER_STEP0_RESET   0x01000080u
#define CEL_TRACKER_STEP1_RESET   0x04000200u
#define CEL_TRACKER_STEP2_RESET   0x10000800u

/* per-die tables, ch below the channel count of the build */
#define CEL_DIES_PER_CHANNEL      8u
#define CEL_LLR_TABLE(ch, die)    (0x400u + 4u * (8u * (ch) + (die)))
#define CEL_RETRY_TABLE(i)        (0x500u + 4u * (i))
#define CEL_RETRY_ENTRIES         16u
#define CEL_RL_OFFSET(ch, die)    (0x600u + 4u * (8u * (ch) + (die)))
#define CEL_LLR_SHIFT(i)          (4u * (i))
#define CEL_LLR_MASK(i)           (0xFu << (4u * (i)))
#define CEL_OFFSET_MASK           0x000000FFu

/* error log, corrected-bit histograms and refresh hints */
#define CEL_LOG_STATUS            0x700u
#define CEL_LOG_DROPPED           0x704u
#define CEL_LOG_CTRL              0x708u
#define CEL_REFRESH               0x70Cu
#define CEL_HIST_CLEAR            0x710u
#define CEL_COPY_BAD0             0x714u
#define CEL_COPY_BAD1             0x718u
#define CEL_LOG_HEAD(w)           (0x720u + 4u * (w))
#define CEL_RUNG_COUNT(r)         (0x740u + 4u * (r))
#define CEL_HIST_CORRECTED(t, b)  (0x800u + 4u * (16u * (t) + (b)))
#define CEL_REFRESH_COUNT(ch, die) (0x880u + 4u * (8u * (ch) + (die)))
#define CEL_LOG_DEPTH             32u
#define CEL_RUNG_COUNTS           18u
#define CEL_HIST_TIERS            2u
#define CEL_HIST_BINS             16u
#define CEL_LOG_STATUS_COUNT_MASK 0x0000FFFFu
#define CEL_LOG_STATUS_OVERFLOW   (1u << 16)
#define CEL_LOG_CTRL_POP          (1u << 0)
#define CEL_LOG_CTRL_CLEAR_DROPPED (1u << 1)
#define CEL_REFRESH_CORRECTED_SHIFT 0
#define CEL_REFRESH_CORRECTED_MASK 0x0000FFFFu
#define CEL_REFRESH_RUNG_SHIFT    16
#define CEL_REFRESH_RUNG_MASK     0x00FF0000u
#define CEL_HIST_CLEAR_CORRECTED  (1u << 0)
#define CEL_HIST_CLEAR_RUNGS      (1u << 1)
#define CEL_HIST_CLEAR_HINTS      (1u << 2)
#define CEL_LOG_HEAD0_KIND_SHIFT  0
#define CEL_LOG_HEAD0_KIND_MASK   0x0000000Fu
#define CEL_LOG_HEAD0_DETAIL_SHIFT 4
#define CEL_LOG_HEAD0_DETAIL_MASK 0x000000F0u
#define CEL_LOG_HEAD0_TIER_SHIFT  8
#define CEL_LOG_HEAD0_TIER_MASK   0x00000300u
#define CEL_LOG_HEAD0_CHAN_SHIFT  10
#define CEL_LOG_HEAD0_CHAN_MASK   0x00001C00u
#define CEL_LOG_HEAD0_DIE_SHIFT   13
#define CEL_LOG_HEAD0_DIE_MASK    0x0000E000u
#define CEL_LOG_HEAD0_RUNG_SHIFT  16
#define CEL_LOG_HEAD0_RUNG_MASK   0x00FF0000u
#define CEL_LOG_HEAD0_MEMORY_SHIFT 24
#define CEL_LOG_HEAD0_MEMORY_MASK 0x3F000000u
#define CEL_LOG_HEAD0_VALID       (1u << 31)
#define CEL_LOG_HEAD1_TAG_MASK    0x0000FFFFu

/* COPY_BAD0 bytes, and COPY_BAD1 byte e for tier-1 engine e; bit c of a byte is code c */
#define CEL_COPY_BAD_ENCODER_SHIFT  0
#define CEL_COPY_BAD_PRECHECK_SHIFT 8
#define CEL_COPY_BAD_CHECKER_SHIFT  16
#define CEL_COPY_BAD_T2_SHIFT       24
#define CEL_COPY_BAD_T1_SHIFT(e)    (8u * (e))
#define CEL_COPY_BAD_MASK           0xFFu

enum cel_log_kind {
  CEL_LOG_MISCORRECTION = 1,
  CEL_LOG_UNCORRECTABLE = 2,
  CEL_LOG_ECC_CORRECTED = 3,
  CEL_LOG_ECC_FAILED = 4,
  CEL_LOG_READ_ERROR = 5,
  CEL_LOG_BUS_ERROR = 6,
  CEL_LOG_TIMEOUT = 7,
  CEL_LOG_ABORT = 8,
  CEL_LOG_ECC_ERROR = 9,
  CEL_LOG_SKIP = 10,
  CEL_LOG_SOFT_REFUSED = 11,
  CEL_LOG_COPY_BAD = 12
};

/* memory of an ECC or code-copy log entry */
#define CEL_LOG_MEM_FB(stream)    (0u + (stream))
#define CEL_LOG_MEM_CODE_TABLE    12u
#define CEL_LOG_MEM_T2_APP        13u
#define CEL_LOG_MEM_T2_MESSAGE    14u
#define CEL_LOG_MEM_T2_DECISION   15u
#define CEL_LOG_MEM_COPY_ENCODER  16u
#define CEL_LOG_MEM_COPY_PRECHECK 17u
#define CEL_LOG_MEM_COPY_CHECKER  18u
#define CEL_LOG_MEM_COPY_T2       19u
#define CEL_LOG_MEM_COPY_T1(e)    (24u + (e))
#define CEL_LOG_MEM_T1_EDGE(e)    (32u + (e))
#define CEL_LOG_MEM_T1_FRAME(e)   (40u + (e))
#define CEL_LOG_MEM_ENC_OUT       56u
#define CEL_LOG_MEM_JOB_ENTRY     57u
#define CEL_LOG_MEM_JOB_STAMP     58u

/* code table */
#define CEL_NUM_CODES             8u
#define CEL_CODE_ENTRIES          704u
#define CEL_CODE_DIMS(c)          (0x1000u + 0x20u * (c))
#define CEL_CODE_CTRL(c)          (0x1004u + 0x20u * (c))
#define CEL_CODE_ENTRY(c, e)      (0x8000u + 0x1000u * (c) + 4u * (e))

#define CEL_CODE_DIMS_MB_SHIFT    0
#define CEL_CODE_DIMS_MB_MASK     0x0000001Fu
#define CEL_CODE_DIMS_NB_SHIFT    8
#define CEL_CODE_DIMS_NB_MASK     0x0000FF00u
#define CEL_CODE_DIMS_COUNT_SHIFT 16
#define CEL_CODE_DIMS_COUNT_MASK  0x03FF0000u
#define CEL_CODE_DIMS_VALUE(mb, nb, count) \
  (((uint32_t)(mb) << CEL_CODE_DIMS_MB_SHIFT) | ((uint32_t)(nb) << CEL_CODE_DIMS_NB_SHIFT) | \
   ((uint32_t)(count) << CEL_CODE_DIMS_COUNT_SHIFT))

#define CEL_CODE_CTRL_ENABLE      (1u << 0)
#define CEL_CODE_CTRL_ENABLED     (1u << 0)
#define CEL_CODE_CTRL_LOADING     (1u << 1)
#define CEL_CODE_CTRL_REFUSED     (1u << 2)
#define CEL_CODE_CTRL_REASON_SHIFT 4
#define CEL_CODE_CTRL_REASON_MASK 0x000000F0u
#define CEL_CODE_CTRL_VERSION_SHIFT 8
#define CEL_CODE_CTRL_VERSION_MASK 0x0000FF00u
#define CEL_CODE_CTRL_INUSE_SHIFT 16
#define CEL_CODE_CTRL_INUSE_MASK  0x01FF0000u

#define CEL_CODE_ENTRY_SHIFT_SHIFT 0
#define CEL_CODE_ENTRY_SHIFT_MASK 0x000000FFu
#define CEL_CODE_ENTRY_COL_SHIFT  8
#define CEL_CODE_ENTRY_COL_MASK   0x0000FF00u
#define CEL_CODE_ENTRY_ROW_SHIFT  16
#define CEL_CODE_ENTRY_ROW_MASK   0x000F0000u
#define CEL_CODE_ENTRY_VALUE(row, col, shift) \
  (((uint32_t)(row) << CEL_CODE_ENTRY_ROW_SHIFT) | ((uint32_t)(col) << CEL_CODE_ENTRY_COL_SHIFT) | \
   ((uint32_t)(shift) << CEL_CODE_ENTRY_SHIFT_SHIFT))

enum cel_refusal {
  CEL_REFUSED_ROWS = 1,
  CEL_REFUSED_COLUMNS = 2,
  CEL_REFUSED_COUNT = 3,
  CEL_REFUSED_ENTRY = 4,
  CEL_REFUSED_PARITY = 5,
  CEL_REFUSED_WEIGHT = 6
};

/* descriptors and completions, little-endian */
enum cel_opcode {
  CEL_OP_WRITE = 1,
  CEL_OP_READ = 2
};

enum cel_status {
  CEL_ST_OK = 0,
  CEL_ST_ERASED = 1,
  CEL_ST_UNCORRECTABLE = 2,
  CEL_ST_BAD_DESCRIPTOR = 3,
  CEL_ST_BAD_CODE = 4,
  CEL_ST_BUS_ERROR = 5,
  CEL_ST_TIMEOUT = 6,
  CEL_ST_ABORTED = 7,
  CEL_ST_ECC_ERROR = 8
};

#define CEL_PAGE_BLOCK_SHIFT      0
#define CEL_PAGE_BLOCK_MASK       0x0000FFFFu
#define CEL_PAGE_WORDLINE_SHIFT   16
#define CEL_PAGE_WORDLINE_MASK    0x03FF0000u
#define CEL_PAGE_TYPE_SHIFT       26
#define CEL_PAGE_TYPE_MASK        0x0C000000u
#define CEL_PAGE_UNIT_SHIFT       28
#define CEL_PAGE_UNIT_MASK        0x70000000u
#define CEL_PAGE_FRAME            (1u << 31)

#define CEL_META_MAX              64u
#define CEL_ADDR_ALIGN            32u

struct cel_desc {
  uint8_t opcode;
  uint8_t code_id;
  uint8_t channel;
  uint8_t die;
  uint16_t tag;
  uint8_t meta_len;
  uint8_t flags;
  uint32_t page;
  uint32_t reserved0;
  uint64_t data_addr;
  uint64_t meta_addr;
  uint64_t soft_addr;
  uint8_t reserved1[24];
};

#define CEL_CPL_PHASE             (1u << 0)
#define CEL_CPL_POISON            (1u << 1)
#define CEL_CPL_MISCORRECTION     (1u << 2)
#define CEL_CPL_REFRESH_HINT      (1u << 3)
#define CEL_CPL_GC                (1u << 4)

struct cel_cpl {
  uint16_t tag;
  uint8_t status;
  uint8_t flags;
  uint8_t rung;
  uint8_t iterations;
  uint16_t corrected;
  uint16_t corrected_0to1;
  uint16_t corrected_1to0;
  uint32_t reserved;
};

CEL_STATIC_ASSERT(sizeof(struct cel_desc) == 64, "descriptor size");
CEL_STATIC_ASSERT(offsetof(struct cel_desc, tag) == 4, "descriptor tag");
CEL_STATIC_ASSERT(offsetof(struct cel_desc, meta_len) == 6, "descriptor meta_len");
CEL_STATIC_ASSERT(offsetof(struct cel_desc, page) == 8, "descriptor page");
CEL_STATIC_ASSERT(offsetof(struct cel_desc, data_addr) == 16, "descriptor data_addr");
CEL_STATIC_ASSERT(offsetof(struct cel_desc, meta_addr) == 24, "descriptor meta_addr");
CEL_STATIC_ASSERT(offsetof(struct cel_desc, soft_addr) == 32, "descriptor soft_addr");
CEL_STATIC_ASSERT(sizeof(struct cel_cpl) == 16, "completion size");
CEL_STATIC_ASSERT(offsetof(struct cel_cpl, status) == 2, "completion status");
CEL_STATIC_ASSERT(offsetof(struct cel_cpl, flags) == 3, "completion flags");
CEL_STATIC_ASSERT(offsetof(struct cel_cpl, corrected) == 6, "completion corrected");
CEL_STATIC_ASSERT(offsetof(struct cel_cpl, corrected_1to0) == 10, "completion corrected_1to0");

#endif
