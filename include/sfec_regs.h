#ifndef SFEC_REGS_H
#define SFEC_REGS_H

#include <stdint.h>

/* Global registers */
#define SFEC_ID                 0x000u
#define SFEC_STATUS             0x004u
#define SFEC_HARQ_CTRL          0x008u
#define SFEC_IRQ_ENABLE         0x00Cu
#define SFEC_IRQ_STATUS         0x010u
#define SFEC_PERF_CTRL          0x014u
#define SFEC_CYCLE_COUNT        0x018u
#define SFEC_ENGINE0_BUSY       0x01Cu
#define SFEC_ENGINE1_BUSY       0x020u
#define SFEC_BLOCKS_DECODED     0x024u

#define SFEC_ID_VALUE           0x5FEC0001u
#define SFEC_STATUS_POISON      (1u << 4)

/* Ring registers */
#define SFEC_RING_BASE(r)       (0x100u + 0x40u * (uint32_t)(r))
#define SFEC_RING_DESC_BASE_LO  0x00u
#define SFEC_RING_DESC_BASE_HI  0x04u
#define SFEC_RING_CPL_BASE_LO   0x08u
#define SFEC_RING_CPL_BASE_HI   0x0Cu
#define SFEC_RING_SIZE_LOG2     0x10u
#define SFEC_RING_CTRL          0x14u
#define SFEC_RING_CMD           0x18u
#define SFEC_RING_STATUS        0x1Cu
#define SFEC_RING_DESC_PROD     0x20u
#define SFEC_RING_DESC_CONS     0x24u
#define SFEC_RING_CPL_PROD      0x28u
#define SFEC_RING_CPL_CONS      0x2Cu

#define SFEC_RING_CTRL_ENABLE   (1u << 0)
#define SFEC_RING_CTRL_WEIGHT(w) (((uint32_t)(w) & 0xFu) << 8)
#define SFEC_RING_CMD_RESET_IDX (1u << 0)
#define SFEC_RING_CMD_CLEAR_ERR (1u << 1)
#define SFEC_RING_STATUS_ERROR  (1u << 0)
#define SFEC_RING_STATUS_BUSY   (1u << 1)

enum sfec_ring {
  SFEC_RING_LDPC_DECODE = 0,
  SFEC_RING_LDPC_ENCODE = 1,
  SFEC_RING_POLAR_DECODE = 2,
  SFEC_RING_POLAR_ENCODE = 3
};

enum sfec_status {
  SFEC_STATUS_OK = 0,
  SFEC_STATUS_CRC_FAIL = 1,
  SFEC_STATUS_INVALID_PARAM = 2,
  SFEC_STATUS_AXI_ERROR = 3,
  SFEC_STATUS_FETCH_ERROR = 4,
  SFEC_STATUS_HARQ_DEP = 5
};

/* Ring 0 descriptor, word 2 */
#define SFEC_DEC_W2_BG2         (1u << 0)
#define SFEC_DEC_W2_QM(q)       (((uint32_t)(q) & 0xFu) << 4)
#define SFEC_DEC_W2_LAYERS(n)   (((uint32_t)(n) & 0x7u) << 8)
#define SFEC_DEC_W2_RV(v)       (((uint32_t)(v) & 0x3u) << 12)
#define SFEC_DEC_W2_MAX_ITER(n) (((uint32_t)(n) & 0x1Fu) << 16)
#define SFEC_DEC_W2_EARLY_TERM  (1u << 24)
#define SFEC_DEC_W2_COMBINE     (1u << 25)
#define SFEC_DEC_W2_WRITEBACK   (1u << 26)
#define SFEC_DEC_W2_LBRM        (1u << 27)

struct sfec_ldpc_dec_desc {
  uint32_t cookie;
  uint32_t tbs;
  uint32_t flags;
  uint32_t coded_bits;
  uint32_t tbs_lbrm;
  uint32_t harq_span;
  uint32_t llr_addr_lo;
  uint32_t llr_addr_hi;
  uint32_t out_addr_lo;
  uint32_t out_addr_hi;
  uint32_t harq_addr_lo;
  uint32_t harq_addr_hi;
  uint32_t reserved[4];
};

struct sfec_completion {
  uint32_t cookie_status; /* cookie [15:0], status [23:16] */
  uint32_t desc_index;
  uint32_t result[8];
  uint32_t reserved[6];
};

#endif
