#ifndef ABX_REGS_H
#define ABX_REGS_H

#include <stdint.h>

#define ABX_FIELD_GET(word, field) (((uint32_t)(word) & field##_MASK) >> field##_SHIFT)
#define ABX_FIELD_SET(field, value) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

#define ABX_NUM_RINGS 4u
#define ABX_NUM_JOBS 4u
#define ABX_NUM_COUNTERS 30u
#define ABX_LINE_BYTES 64u
#define ABX_MAX_ROW_LEN 1024u
#define ABX_MAX_FANOUT 64u
#define ABX_ABORT_DRAIN_CYCLES 64u

/* register offsets */
#define ABX_REG_ID 0x000u
#define ABX_REG_VERSION 0x004u
#define ABX_REG_CTRL 0x008u
#define ABX_REG_STATUS 0x00Cu
#define ABX_REG_SPLIT 0x010u
#define ABX_REG_ABORT 0x014u
#define ABX_REG_IRQ_STATUS 0x018u
#define ABX_REG_IRQ_ENABLE 0x01Cu
#define ABX_REG_ERR_INFO 0x020u
#define ABX_REG_ERR_RING_INDEX 0x024u
#define ABX_REG_ERR_NODE 0x028u
#define ABX_REG_ERR_EDGE 0x02Cu
#define ABX_REG_CPL_BASE_LO 0x030u
#define ABX_REG_CPL_BASE_HI 0x034u
#define ABX_REG_CPL_SIZE 0x038u
#define ABX_REG_CPL_PROD 0x03Cu
#define ABX_REG_CPL_CONS 0x040u
#define ABX_REG_CPL_ERR 0x044u

#define ABX_REG_RING_BASE 0x100u
#define ABX_REG_RING_STRIDE 0x020u
#define ABX_RING_BASE_LO 0x000u
#define ABX_RING_BASE_HI 0x004u
#define ABX_RING_SIZE 0x008u
#define ABX_RING_CTRL 0x00Cu
#define ABX_RING_TAIL 0x010u
#define ABX_RING_HEAD 0x014u
#define ABX_REG_RING(r, reg) (ABX_REG_RING_BASE + ABX_REG_RING_STRIDE * (uint32_t)(r) + (reg))
#define ABX_REG_RING_BASE_LO(r) ABX_REG_RING((r), ABX_RING_BASE_LO)
#define ABX_REG_RING_BASE_HI(r) ABX_REG_RING((r), ABX_RING_BASE_HI)
#define ABX_REG_RING_SIZE(r) ABX_REG_RING((r), ABX_RING_SIZE)
#define ABX_REG_RING_CTRL(r) ABX_REG_RING((r), ABX_RING_CTRL)
#define ABX_REG_RING_TAIL(r) ABX_REG_RING((r), ABX_RING_TAIL)
#define ABX_REG_RING_HEAD(r) ABX_REG_RING((r), ABX_RING_HEAD)

#define ABX_REG_COUNTER_BASE 0x200u
#define ABX_REG_CNT_LO(i) (ABX_REG_COUNTER_BASE + 8u * (uint32_t)(i))
#define ABX_REG_CNT_HI(i) (ABX_REG_COUNTER_BASE + 8u * (uint32_t)(i) + 4u)

/* register values and fields */
#define ABX_ID_VALUE 0x41425847u
/* release 1.1, interface version 1.1 */
#define ABX_VERSION_VALUE 0x00010100u

#define ABX_CTRL_PORT1_ENABLE_SHIFT 0u
#define ABX_CTRL_PORT1_ENABLE_MASK 0x00000001u
#define ABX_CTRL_INVALIDATE_SHIFT 1u
#define ABX_CTRL_INVALIDATE_MASK 0x00000002u
#define ABX_CTRL_COUNTER_CLEAR_SHIFT 2u
#define ABX_CTRL_COUNTER_CLEAR_MASK 0x00000004u

#define ABX_STATUS_PORT1_ACTIVE_SHIFT 0u
#define ABX_STATUS_PORT1_ACTIVE_MASK 0x00000001u
#define ABX_STATUS_IDLE_SHIFT 1u
#define ABX_STATUS_IDLE_MASK 0x00000002u
#define ABX_STATUS_INVAL_BUSY_SHIFT 2u
#define ABX_STATUS_INVAL_BUSY_MASK 0x00000004u
#define ABX_STATUS_JOBS_SHIFT 4u
#define ABX_STATUS_JOBS_MASK 0x000000F0u

#define ABX_SPLIT_THRESHOLD_SHIFT 0u
#define ABX_SPLIT_THRESHOLD_MASK 0xFFFFFFC0u
#define ABX_SPLIT_DEFAULT 2048u

#define ABX_ABORT_RING(r) (1u << (uint32_t)(r))

#define ABX_IRQ_DONE 0x00000001u
#define ABX_IRQ_ERROR 0x00000002u
#define ABX_IRQ_CPL_WRITE_ERR 0x00000004u
#define ABX_IRQ_FETCH_ERR 0x00000008u
#define ABX_IRQ_ALL 0x0000000Fu

#define ABX_ERR_INFO_VALID_SHIFT 0u
#define ABX_ERR_INFO_VALID_MASK 0x00000001u
#define ABX_ERR_INFO_RING_SHIFT 1u
#define ABX_ERR_INFO_RING_MASK 0x00000006u
#define ABX_ERR_INFO_STATUS_SHIFT 4u
#define ABX_ERR_INFO_STATUS_MASK 0x000000F0u
#define ABX_ERR_INFO_CODE_SHIFT 8u
#define ABX_ERR_INFO_CODE_MASK 0x0000FF00u
#define ABX_ERR_INFO_JOB_ID_SHIFT 16u
#define ABX_ERR_INFO_JOB_ID_MASK 0xFFFF0000u

#define ABX_ERR_RING_INDEX_SHIFT 0u
#define ABX_ERR_RING_INDEX_MASK 0x0000FFFFu

#define ABX_BASE_LO_MASK 0xFFFFFFC0u
#define ABX_BASE_HI_MASK 0x0000FFFFu
#define ABX_SIZE_LOG2_SHIFT 0u
#define ABX_SIZE_LOG2_MASK 0x0000001Fu
#define ABX_SIZE_LOG2_MIN 1u
#define ABX_SIZE_LOG2_MAX 16u
#define ABX_INDEX_SHIFT 0u
#define ABX_INDEX_MASK 0x0000FFFFu

#define ABX_CPL_ERR_VALID_SHIFT 0u
#define ABX_CPL_ERR_VALID_MASK 0x00000001u
#define ABX_CPL_ERR_RING_SHIFT 1u
#define ABX_CPL_ERR_RING_MASK 0x00000006u
#define ABX_CPL_ERR_JOB_ID_SHIFT 16u
#define ABX_CPL_ERR_JOB_ID_MASK 0xFFFF0000u

#define ABX_RING_CTRL_ENABLE_SHIFT 0u
#define ABX_RING_CTRL_ENABLE_MASK 0x00000001u
#define ABX_RING_CTRL_PRIORITY_SHIFT 4u
#define ABX_RING_CTRL_PRIORITY_MASK 0x00000030u

/* enums */
typedef enum {
  ABX_OP_SUM = 0,
  ABX_OP_WSUM = 1,
  ABX_OP_MEAN = 2,
  ABX_OP_MAX = 3,
  ABX_OP_MIN = 4,
  ABX_OP_SAMPLE = 5
} abx_op_t;

typedef enum {
  ABX_IN_FP32 = 0,
  ABX_IN_BF16 = 1,
  ABX_IN_INT8 = 2
} abx_in_fmt_t;

typedef enum {
  ABX_OUT_FP32 = 0,
  ABX_OUT_BF16 = 1,
  ABX_OUT_INT32 = 2
} abx_out_fmt_t;

typedef enum {
  ABX_STATUS_OK = 0,
  ABX_STATUS_INVALID = 1,
  ABX_STATUS_ERROR = 2,
  ABX_STATUS_ABORTED = 3
} abx_status_t;

typedef enum {
  ABX_ERR_NONE = 0,
  ABX_ERR_DESC_FETCH = 1,
  ABX_ERR_DESC_CHECK = 2,
  ABX_ERR_ROWPTR_READ = 3,
  ABX_ERR_ROWPTR_BAD = 4,
  ABX_ERR_INDEX_READ = 5,
  ABX_ERR_WEIGHT_READ = 6,
  ABX_ERR_INDEX_RANGE = 7,
  ABX_ERR_FEAT_READ = 8,
  ABX_ERR_OUT_WRITE = 9,
  ABX_ERR_ABORT = 10
} abx_err_t;

typedef enum {
  ABX_BAD_ROW_LEN = 0,
  ABX_BAD_OP = 1,
  ABX_BAD_IN_FMT = 2,
  ABX_BAD_OUT_FMT = 3,
  ABX_BAD_FEAT_ALIGN = 4,
  ABX_BAD_FEAT_FIT = 5,
  ABX_BAD_FEAT_STRIDE = 6,
  ABX_BAD_OUT_STRIDE = 7,
  ABX_BAD_OUT_ALIGN = 8,
  ABX_BAD_STREAM_ALIGN = 9,
  ABX_BAD_WFRAC = 10,
  ABX_BAD_RESERVED = 11,
  ABX_BAD_FANOUT = 12,
  ABX_BAD_EXT_RESERVED = 13,
  ABX_BAD_EXT_RING = 14,
  ABX_BAD_SAMPLE_OP = 15 /* op 5 with R not equal to K or output not INT32 */
} abx_bad_bit_t;

#define ABX_BAD_BITS 16u

typedef enum {
  ABX_CNT_ACTIVE = 0,
  ABX_CNT_FEAT_BEATS0 = 1,
  ABX_CNT_FEAT_BEATS1 = 2,
  ABX_CNT_TREE_BUSY = 3,
  ABX_CNT_INDEX_STALL = 4,
  ABX_CNT_EDGES = 5,
  ABX_CNT_ROWS = 6,
  ABX_CNT_CACHE_LOOKUP = 7,
  ABX_CNT_CACHE_HIT = 8,
  ABX_CNT_CACHE_MISS = 9,
  ABX_CNT_CACHE_MERGE = 10,
  ABX_CNT_CACHE_BYPASS = 11,
  ABX_CNT_PF_N = 12,
  ABX_CNT_PF_P = 13,
  ABX_CNT_PF_A = 14,
  ABX_CNT_PF_ALPHA = 15,
  ABX_CNT_PF_B = 16,
  ABX_CNT_PF_BETA = 17,
  ABX_CNT_PF_D = 18,
  ABX_CNT_PF_DELTA = 19,
  ABX_CNT_PF_MD = 20,
  ABX_CNT_PF_MF = 21,
  ABX_CNT_PF_MP = 22,
  ABX_CNT_PF_M = 23,
  ABX_CNT_PICKS = 24,
  ABX_CNT_PICK_REPLACE = 25,
  ABX_CNT_PICK_LOOKUP = 26,
  ABX_CNT_PICK_HIT = 27,
  ABX_CNT_PICK_MISS = 28,
  ABX_CNT_PICK_MERGE = 29
} abx_counter_t;

/* descriptor, 64 bytes in a descriptor ring */
typedef struct {
  uint32_t control;
  uint32_t int8_scale;
  uint32_t node_first;
  uint32_t node_count;
  uint32_t rowptr_base_lo;
  uint32_t rowptr_base_hi;
  uint32_t col_base_lo;
  uint32_t col_base_hi;
  uint32_t weight_base_lo;
  uint32_t weight_base_hi;
  uint32_t feat_base_lo;
  uint32_t feat_base_hi;
  uint32_t feat_rows;
  uint32_t feat_lines;
  uint32_t out_base_lo;
  uint32_t out_base_hi;
} abx_desc_t;

typedef char abx_desc_size_check[(sizeof(abx_desc_t) == 64u) ? 1 : -1];

/* word 0 */
#define ABX_DESC_JOB_ID_SHIFT 0u
#define ABX_DESC_JOB_ID_MASK 0x0000FFFFu
#define ABX_DESC_OP_SHIFT 16u
#define ABX_DESC_OP_MASK 0x00070000u
#define ABX_DESC_IN_FMT_SHIFT 20u
#define ABX_DESC_IN_FMT_MASK 0x00300000u
#define ABX_DESC_OUT_FMT_SHIFT 24u
#define ABX_DESC_OUT_FMT_MASK 0x03000000u
#define ABX_DESC_RELU_SHIFT 26u
#define ABX_DESC_RELU_MASK 0x04000000u
#define ABX_DESC_BYPASS_SHIFT 27u
#define ABX_DESC_BYPASS_MASK 0x08000000u
#define ABX_DESC_IRQ_EN_SHIFT 28u
#define ABX_DESC_IRQ_EN_MASK 0x10000000u
#define ABX_DESC_INVALIDATE_SHIFT 29u
#define ABX_DESC_INVALIDATE_MASK 0x20000000u
#define ABX_DESC_FENCE_SHIFT 30u
#define ABX_DESC_FENCE_MASK 0x40000000u
#define ABX_DESC_EXT_SHIFT 31u
#define ABX_DESC_EXT_MASK 0x80000000u
#define ABX_DESC_W0_RESERVED_MASK 0x00C80000u

/* words 5, 7, 9, 11 and 15, above the high address bits */
#define ABX_DESC_ADDR_HI_SHIFT 0u
#define ABX_DESC_ADDR_HI_MASK 0x0000FFFFu
#define ABX_DESC_ROW_LEN_SHIFT 16u
#define ABX_DESC_ROW_LEN_MASK 0x07FF0000u
#define ABX_DESC_W5_RESERVED_MASK 0x08000000u
#define ABX_DESC_WFRAC_SHIFT 28u
#define ABX_DESC_WFRAC_MASK 0xF0000000u
#define ABX_DESC_FEAT_STRIDE_SHIFT 16u
#define ABX_DESC_FEAT_STRIDE_MASK 0xFFFF0000u
#define ABX_DESC_OUT_STRIDE_SHIFT 16u
#define ABX_DESC_OUT_STRIDE_MASK 0xFFFF0000u
#define ABX_DESC_W11_RESERVED_MASK 0xFFFF0000u
#define ABX_DESC_W15_RESERVED_MASK 0xFFFF0000u

/* descriptor extension, in the ring slot after a descriptor with ext set */
typedef struct {
  uint32_t mark;
  uint32_t sampling;
  uint32_t seed_lo;
  uint32_t seed_hi;
  uint32_t reserved[12];
} abx_ext_t;

typedef char abx_ext_size_check[(sizeof(abx_ext_t) == 64u) ? 1 : -1];

/* word 0 */
#define ABX_EXT_MARK_SHIFT 31u
#define ABX_EXT_MARK_MASK 0x80000000u
#define ABX_EXT_MARK_OP_SHIFT 16u
#define ABX_EXT_MARK_OP_MASK 0x00070000u
#define ABX_EXT_MARK_OP 7u
#define ABX_EXT_MARK_WORD 0x80070000u
#define ABX_EXT_W0_RESERVED_MASK 0x7FF8FFFFu

/* word 1 */
#define ABX_EXT_SAMPLE_SHIFT 0u
#define ABX_EXT_SAMPLE_MASK 0x00000001u
#define ABX_EXT_REPLACE_SHIFT 1u
#define ABX_EXT_REPLACE_MASK 0x00000002u
#define ABX_EXT_FANOUT_SHIFT 8u
#define ABX_EXT_FANOUT_MASK 0x00007F00u
#define ABX_EXT_W1_RESERVED_MASK 0xFFFF80FCu

/* completion record, 64 bytes in the completion ring */
typedef struct {
  uint32_t summary;
  uint32_t ring_index;
  uint32_t err_node;
  uint32_t err_edge;
  uint32_t rows_written;
  uint32_t bad_mask;
  uint32_t zero[10];
} abx_cpl_t;

typedef char abx_cpl_size_check[(sizeof(abx_cpl_t) == 64u) ? 1 : -1];

#define ABX_CPL_JOB_ID_SHIFT 0u
#define ABX_CPL_JOB_ID_MASK 0x0000FFFFu
#define ABX_CPL_RING_SHIFT 16u
#define ABX_CPL_RING_MASK 0x00030000u
#define ABX_CPL_STATUS_SHIFT 20u
#define ABX_CPL_STATUS_MASK 0x00F00000u
#define ABX_CPL_CODE_SHIFT 24u
#define ABX_CPL_CODE_MASK 0xFF000000u
#define ABX_CPL_RING_INDEX_SHIFT 0u
#define ABX_CPL_RING_INDEX_MASK 0x0000FFFFu
#define ABX_CPL_BAD_MASK_SHIFT 0u
#define ABX_CPL_BAD_MASK_MASK 0x0000FFFFu

#endif
