#ifndef RSY_DD_REGS_H
#define RSY_DD_REGS_H

#include <stdint.h>

/* build: define RSY_DD_LARGE or RSY_DD_SMALL */
#if defined(RSY_DD_LARGE)
#define RSY_DD_ROWS 16u
#define RSY_DD_K_MAX 4u
#define RSY_DD_C_LOG2_MIN 4u
#define RSY_DD_C_LOG2_MAX 12u
#define RSY_DD_LEN_LOG2_MAX 24u
#define RSY_DD_BEAT_BYTES 64u
#define RSY_DD_BEAT_SAMPLES 32u
#define RSY_DD_BURST_BEATS 8u
#define RSY_DD_READ_BURSTS 64u
#define RSY_DD_WRITE_BURSTS 64u
#define RSY_DD_DESC_BEATS 1u
#define RSY_DD_BUILD_CODE 0x4Cu
#elif defined(RSY_DD_SMALL)
#define RSY_DD_ROWS 8u
#define RSY_DD_K_MAX 3u
#define RSY_DD_C_LOG2_MIN 3u
#define RSY_DD_C_LOG2_MAX 10u
#define RSY_DD_LEN_LOG2_MAX 22u
#define RSY_DD_BEAT_BYTES 32u
#define RSY_DD_BEAT_SAMPLES 16u
#define RSY_DD_BURST_BEATS 16u
#define RSY_DD_READ_BURSTS 32u
#define RSY_DD_WRITE_BURSTS 32u
#define RSY_DD_DESC_BEATS 2u
#define RSY_DD_BUILD_CODE 0x53u
#else
#error "define RSY_DD_LARGE or RSY_DD_SMALL"
#endif

/* registers */
#define RSY_DD_REG_ID 0x000u
#define RSY_DD_REG_CONFIG 0x004u
#define RSY_DD_REG_CTRL 0x008u
#define RSY_DD_REG_STATUS 0x00Cu
#define RSY_DD_REG_IRQ_STATUS 0x010u
#define RSY_DD_REG_IRQ_ENABLE 0x014u
#define RSY_DD_REG_DESC_BASE_LO 0x018u
#define RSY_DD_REG_DESC_BASE_HI 0x01Cu
#define RSY_DD_REG_DESC_SIZE 0x020u
#define RSY_DD_REG_DESC_TAIL 0x024u
#define RSY_DD_REG_DESC_HEAD 0x028u
#define RSY_DD_REG_JOBS 0x040u
#define RSY_DD_REG_READ_ERRORS 0x044u
#define RSY_DD_REG_WRITE_ERRORS 0x048u
#define RSY_DD_REG_OUT_SAMPLES_LO 0x050u
#define RSY_DD_REG_OUT_SAMPLES_HI 0x054u
#define RSY_DD_REG_SAT_SAMPLES_LO 0x058u
#define RSY_DD_REG_SAT_SAMPLES_HI 0x05Cu
#define RSY_DD_REG_BUSY_LO 0x060u
#define RSY_DD_REG_BUSY_HI 0x064u
#define RSY_DD_REG_WAIT_RING_LO 0x068u
#define RSY_DD_REG_WAIT_RING_HI 0x06Cu
#define RSY_DD_REG_WAIT_OUT_LO 0x070u
#define RSY_DD_REG_WAIT_OUT_HI 0x074u

/* ID and CONFIG */
#define RSY_DD_ID_BASE 0x52534400u
#define RSY_DD_ID_BUILD_MASK 0x000000FFu
#define RSY_DD_CONFIG_ROWS_SHIFT 0u
#define RSY_DD_CONFIG_ROWS_MASK 0x000000FFu
#define RSY_DD_CONFIG_C_LOG2_SHIFT 8u
#define RSY_DD_CONFIG_C_LOG2_MASK 0x00000F00u
#define RSY_DD_CONFIG_LEN_LOG2_SHIFT 16u
#define RSY_DD_CONFIG_LEN_LOG2_MASK 0x001F0000u
#define RSY_DD_CONFIG_BEAT_BYTES_SHIFT 24u
#define RSY_DD_CONFIG_BEAT_BYTES_MASK 0xFF000000u

/* CTRL */
#define RSY_DD_CTRL_ENABLE 0x1u
#define RSY_DD_CTRL_ABORT 0x2u

/* STATUS */
#define RSY_DD_STS_BUSY 0x01u
#define RSY_DD_STS_IDLE 0x02u
#define RSY_DD_STS_ABORT_DONE 0x04u
#define RSY_DD_STS_HALT_DESC 0x08u
#define RSY_DD_STS_HALT_COMPLETION 0x10u

/* IRQ_STATUS and IRQ_ENABLE */
#define RSY_DD_IRQ_DONE 0x1u
#define RSY_DD_IRQ_JOB_ERROR 0x2u
#define RSY_DD_IRQ_HALT 0x4u
#define RSY_DD_IRQ_ABORT_DONE 0x8u
#define RSY_DD_IRQ_MASK 0xFu

/* ring fields */
#define RSY_DD_BASE_LO_MASK 0xFFFFFFC0u
#define RSY_DD_BASE_HI_MASK 0x000000FFu
#define RSY_DD_DESC_SIZE_MASK 0x0000000Fu
#define RSY_DD_DESC_SIZE_MIN 1u
#define RSY_DD_DESC_SIZE_MAX 15u
#define RSY_DD_DESC_PTR_MASK 0x0000FFFFu

/* reset values of registers that do not reset to zero */
#define RSY_DD_ID_RESET (RSY_DD_ID_BASE | RSY_DD_BUILD_CODE)
#define RSY_DD_CONFIG_RESET                                                     \
  ((RSY_DD_ROWS << RSY_DD_CONFIG_ROWS_SHIFT) |                                  \
   (RSY_DD_C_LOG2_MAX << RSY_DD_CONFIG_C_LOG2_SHIFT) |                          \
   (RSY_DD_LEN_LOG2_MAX << RSY_DD_CONFIG_LEN_LOG2_SHIFT) |                      \
   (RSY_DD_BEAT_BYTES << RSY_DD_CONFIG_BEAT_BYTES_SHIFT))
#define RSY_DD_STS_RESET 0x2u
#define RSY_DD_DESC_SIZE_RESET 1u

/* memory layout */
#define RSY_DD_ALIGN_BYTES 64u
#define RSY_DD_BLOCK_BYTES 512u
#define RSY_DD_TABLE_ENTRY_BYTES 2u
#define RSY_DD_OUT_SAMPLE_BYTES 2u

/* descriptor, 64 bytes in the descriptor ring */
#define RSY_DD_DESC_BYTES 64u
#define RSY_DD_DW_IN_LO 0u
#define RSY_DD_DW_IN_HI 1u
#define RSY_DD_DW_OUT_LO 2u
#define RSY_DD_DW_OUT_HI 3u
#define RSY_DD_DW_TABLE_LO 4u
#define RSY_DD_DW_TABLE_HI 5u
#define RSY_DD_DW_IN_PITCH 6u
#define RSY_DD_DW_OUT_PITCH 7u
#define RSY_DD_DW_LEN 8u
#define RSY_DD_DW_TOUT 9u
#define RSY_DD_DW_SHAPE 10u
#define RSY_DD_DW_TAG 11u
#define RSY_DD_ADDR_HI_MASK 0x000000FFu
#define RSY_DD_LEN_MASK 0x01FFFFFFu
#define RSY_DD_TOUT_MASK 0x01FFFFFFu
#define RSY_DD_SHAPE_C_SHIFT 0u
#define RSY_DD_SHAPE_C_MASK 0x0000000Fu
#define RSY_DD_SHAPE_S_SHIFT 4u
#define RSY_DD_SHAPE_S_MASK 0x000000F0u
#define RSY_DD_SHAPE_K_SHIFT 8u
#define RSY_DD_SHAPE_K_MASK 0x00000700u
#define RSY_DD_SHAPE_SHIFT_SHIFT 12u
#define RSY_DD_SHAPE_SHIFT_MASK 0x0001F000u
#define RSY_DD_SHAPE_NARROW 0x00100000u
#define RSY_DD_SHAPE_TABLE 0x00200000u
#define RSY_DD_SHIFT_MAX 15u

/* completion record, written over the job's descriptor slot */
#define RSY_DD_CW_STATUS 0u
#define RSY_DD_CW_TAG 1u
#define RSY_DD_CW_SATURATED 2u
#define RSY_DD_CW_CYCLES 3u
#define RSY_DD_CW_SAMPLES 4u
#define RSY_DD_COMPLETION_STATUS_MASK 0x00000007u
#define RSY_DD_COMPLETION_DONE 0x80000000u

/* completion status */
#define RSY_DD_STATUS_OK 0u
#define RSY_DD_STATUS_INVALID 1u
#define RSY_DD_STATUS_RANGE 2u
#define RSY_DD_STATUS_READ_ERROR 3u
#define RSY_DD_STATUS_WRITE_ERROR 4u
#define RSY_DD_STATUS_ABORTED 5u

struct rsy_dd_descriptor {
  uint32_t in_lo;
  uint32_t in_hi;
  uint32_t out_lo;
  uint32_t out_hi;
  uint32_t table_lo;
  uint32_t table_hi;
  uint32_t in_pitch;
  uint32_t out_pitch;
  uint32_t len;
  uint32_t tout;
  uint32_t shape;
  uint32_t tag;
  uint32_t unused[4];
};

struct rsy_dd_completion {
  uint32_t status;
  uint32_t tag;
  uint32_t saturated;
  uint32_t cycles;
  uint32_t samples;
  uint32_t zero[11];
};

_Static_assert(sizeof(struct rsy_dd_descriptor) == RSY_DD_DESC_BYTES, "descriptor size");
_Static_assert(sizeof(struct rsy_dd_completion) == RSY_DD_DESC_BYTES, "completion size");

#endif
