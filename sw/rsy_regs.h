#ifndef RSY_REGS_H
#define RSY_REGS_H

#include <stdint.h>

/* build: define RSY_LARGE or RSY_SMALL, as the RTL file lists do */
#if defined(RSY_LARGE)
#define RSY_H 32u
#define RSY_LEVELS 5u
#define RSY_QUEUES 8u
#define RSY_MAX_BINS_LOG2 23u
#define RSY_BEAT_BYTES 64u
#define RSY_BEAT_BINS 32u
#define RSY_SUM_BITS 21u
#define RSY_RECORDS_PER_BEAT 4u
#define RSY_BUILD_CODE 0x4Cu
#elif defined(RSY_SMALL)
#define RSY_H 16u
#define RSY_LEVELS 4u
#define RSY_QUEUES 4u
#define RSY_MAX_BINS_LOG2 21u
#define RSY_BEAT_BYTES 32u
#define RSY_BEAT_BINS 16u
#define RSY_SUM_BITS 20u
#define RSY_RECORDS_PER_BEAT 2u
#define RSY_BUILD_CODE 0x53u
#else
#error "define RSY_LARGE or RSY_SMALL"
#endif

/* global registers */
#define RSY_REG_ID 0x000u
#define RSY_REG_CONFIG 0x004u
#define RSY_REG_INTERVAL 0x008u
#define RSY_REG_IRQ_SUMMARY 0x00Cu
#define RSY_REG_BUSY_LO 0x010u
#define RSY_REG_BUSY_HI 0x014u
#define RSY_REG_STALL_LANE_LO 0x018u
#define RSY_REG_STALL_LANE_HI 0x01Cu
#define RSY_REG_STALL_CREDIT_LO 0x020u
#define RSY_REG_STALL_CREDIT_HI 0x024u
#define RSY_REG_READ_BURSTS_LO 0x028u
#define RSY_REG_READ_BURSTS_HI 0x02Cu
#define RSY_REG_READ_BEATS_LO 0x030u
#define RSY_REG_READ_BEATS_HI 0x034u

/* queue register blocks */
#define RSY_QBLOCK_BASE 0x100u
#define RSY_QBLOCK_STRIDE 0x080u
#define RSY_QREG(queue, offset) (RSY_QBLOCK_BASE + RSY_QBLOCK_STRIDE * (queue) + (offset))

#define RSY_QR_CTRL 0x00u
#define RSY_QR_STATUS 0x04u
#define RSY_QR_DESC_BASE_LO 0x08u
#define RSY_QR_DESC_BASE_HI 0x0Cu
#define RSY_QR_DESC_SIZE 0x10u
#define RSY_QR_DESC_TAIL 0x14u
#define RSY_QR_DESC_HEAD 0x18u
#define RSY_QR_QUANTUM 0x1Cu
#define RSY_QR_CAND_BASE_LO 0x20u
#define RSY_QR_CAND_BASE_HI 0x24u
#define RSY_QR_CAND_SIZE 0x28u
#define RSY_QR_CAND_HEAD 0x2Cu
#define RSY_QR_CAND_TAIL 0x30u
#define RSY_QR_QUOTA_SPECTRUM 0x34u
#define RSY_QR_QUOTA_INTERVAL 0x38u
#define RSY_QR_IRQ_STATUS 0x3Cu
#define RSY_QR_IRQ_ENABLE 0x40u
#define RSY_QR_JOBS 0x44u
#define RSY_QR_BINS_LO 0x48u
#define RSY_QR_BINS_HI 0x4Cu
#define RSY_QR_RECORDS 0x50u
#define RSY_QR_DROP_SPECTRUM 0x54u
#define RSY_QR_DROP_INTERVAL 0x58u
#define RSY_QR_READ_ERRORS 0x5Cu
#define RSY_QR_WRITE_ERRORS 0x60u

/* ID and CONFIG */
#define RSY_ID_BASE 0x52535900u
#define RSY_ID_BUILD_MASK 0x000000FFu
#define RSY_CONFIG_H_SHIFT 0u
#define RSY_CONFIG_H_MASK 0x000000FFu
#define RSY_CONFIG_LEVELS_SHIFT 8u
#define RSY_CONFIG_LEVELS_MASK 0x00000F00u
#define RSY_CONFIG_QUEUES_SHIFT 12u
#define RSY_CONFIG_QUEUES_MASK 0x0000F000u
#define RSY_CONFIG_MAX_BINS_LOG2_SHIFT 16u
#define RSY_CONFIG_MAX_BINS_LOG2_MASK 0x001F0000u
#define RSY_CONFIG_BEAT_BYTES_SHIFT 24u
#define RSY_CONFIG_BEAT_BYTES_MASK 0xFF000000u

/* QCTRL */
#define RSY_QCTRL_ENABLE 0x1u
#define RSY_QCTRL_DRAIN 0x2u
#define RSY_QCTRL_ABORT 0x4u

/* QSTATUS */
#define RSY_QSTATUS_BUSY 0x01u
#define RSY_QSTATUS_IDLE 0x02u
#define RSY_QSTATUS_DRAINED 0x04u
#define RSY_QSTATUS_ABORT_DONE 0x08u
#define RSY_QSTATUS_HALT_DESC 0x10u
#define RSY_QSTATUS_HALT_COMPLETION 0x20u

/* IRQ_STATUS and IRQ_ENABLE */
#define RSY_IRQ_DONE 0x1u
#define RSY_IRQ_ERROR 0x2u
#define RSY_IRQ_DRAINED 0x4u
#define RSY_IRQ_ABORT_DONE 0x8u

/* ring and quota fields */
#define RSY_BASE_LO_MASK 0xFFFFFFC0u
#define RSY_BASE_HI_MASK 0x000000FFu
#define RSY_DESC_SIZE_MASK 0x0000000Fu
#define RSY_DESC_SIZE_MIN 1u
#define RSY_DESC_SIZE_MAX 15u
#define RSY_DESC_PTR_MASK 0x0000FFFFu
#define RSY_CAND_SIZE_MASK 0x0000001Fu
#define RSY_CAND_SIZE_MIN 2u
#define RSY_CAND_SIZE_MAX 24u
#define RSY_QUANTUM_MASK 0x00FFFFFFu
#define RSY_QUOTA_MASK 0x00FFFFFFu

/* reset values of registers that do not reset to zero */
#define RSY_ID_RESET (RSY_ID_BASE | RSY_BUILD_CODE)
#define RSY_CONFIG_RESET                                                    \
  ((RSY_H << RSY_CONFIG_H_SHIFT) | (RSY_LEVELS << RSY_CONFIG_LEVELS_SHIFT) | \
   (RSY_QUEUES << RSY_CONFIG_QUEUES_SHIFT) |                                 \
   (RSY_MAX_BINS_LOG2 << RSY_CONFIG_MAX_BINS_LOG2_SHIFT) |                   \
   (RSY_BEAT_BYTES << RSY_CONFIG_BEAT_BYTES_SHIFT))
#define RSY_QSTATUS_RESET 0x2u
#define RSY_DESC_SIZE_RESET 1u
#define RSY_QUANTUM_RESET 4096u
#define RSY_CAND_SIZE_RESET 2u

/* spectrum: nbins Q8.8 powers, two bytes each */
#define RSY_SPECTRUM_ALIGN 256u
#define RSY_BIN_BYTES 2u

/* descriptor, 64 bytes in the descriptor ring */
#define RSY_DESC_BYTES 64u
#define RSY_DW_ADDR_LO 0u
#define RSY_DW_ADDR_HI 1u
#define RSY_DW_NBINS 2u
#define RSY_DW_WINDOW 3u
#define RSY_DW_BEAM_DM 4u
#define RSY_DW_TAG 5u
#define RSY_DW_THRESH 6u
#define RSY_DESC_ADDR_HI_MASK 0x000000FFu
#define RSY_DESC_NBINS_MASK 0x00FFFFFFu
#define RSY_DESC_WINDOW_MASK 0x0000000Fu
#define RSY_DESC_WINDOW_MIN 1u
#define RSY_DESC_WINDOW_MAX 8u
#define RSY_BEAM_SHIFT 0u
#define RSY_BEAM_MASK 0x0000FFFFu
#define RSY_DM_SHIFT 16u
#define RSY_DM_MASK 0xFFFF0000u
#define RSY_THRESH_MASK 0x00FFFFFFu

/* candidate record, 16 bytes in the candidate ring */
#define RSY_REC_BYTES 16u
#define RSY_RW_BIN 0u
#define RSY_RW_SUM 1u
#define RSY_RW_BEAM_DM 2u
#define RSY_RW_QUEUE_LEVEL 3u
#define RSY_REC_BIN_MASK 0x007FFFFFu
#define RSY_REC_SUM_MASK 0x001FFFFFu
#define RSY_REC_QUEUE_SHIFT 0u
#define RSY_REC_QUEUE_MASK 0x0000000Fu
#define RSY_REC_LEVEL_SHIFT 8u
#define RSY_REC_LEVEL_MASK 0x00000700u

/* completion record, written over the job's descriptor slot */
#define RSY_CW_STATUS 0u
#define RSY_CW_TAG 1u
#define RSY_CW_FIRST 2u
#define RSY_CW_RECORDS 3u
#define RSY_CW_DROP_SPECTRUM 4u
#define RSY_CW_DROP_INTERVAL 5u
#define RSY_CW_BINS 6u
#define RSY_CW_CHARGE 7u
#define RSY_COMPLETION_STATUS_MASK 0x00000007u
#define RSY_COMPLETION_DONE 0x80000000u

/* completion status */
#define RSY_STATUS_OK 0u
#define RSY_STATUS_INVALID 1u
#define RSY_STATUS_READ_ERROR 2u
#define RSY_STATUS_WRITE_ERROR 3u
#define RSY_STATUS_ABORTED 4u

struct rsy_descriptor {
  uint32_t addr_lo;
  uint32_t addr_hi;
  uint32_t nbins;
  uint32_t window;
  uint32_t beam_dm;
  uint32_t tag;
  uint32_t thresh[RSY_LEVELS];
  uint32_t unused[16 - 6 - RSY_LEVELS];
};

struct rsy_candidate {
  uint32_t bin;
  uint32_t sum;
  uint32_t beam_dm;
  uint32_t queue_level;
};

struct rsy_completion {
  uint32_t status;
  uint32_t tag;
  uint32_t first;
  uint32_t records;
  uint32_t drop_spectrum;
  uint32_t drop_interval;
  uint32_t bins;
  uint32_t charge;
  uint32_t zero[8];
};

_Static_assert(sizeof(struct rsy_descriptor) == RSY_DESC_BYTES, "descriptor size");
_Static_assert(sizeof(struct rsy_candidate) == RSY_REC_BYTES, "record size");
_Static_assert(sizeof(struct rsy_completion) == RSY_DESC_BYTES, "completion size");

#endif
