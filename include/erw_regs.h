/* =============================================================================
 * erw_regs.h : Erwin-LDPC registers, descriptors and completion records
 * ============================================================================= */

#ifndef ERW_REGS_H
#define ERW_REGS_H

#include <stdint.h>

/* =============================================================================
 * Register offsets
 * ============================================================================= */

#define ERW_REG_ID                 0x0000u
#define ERW_REG_CTRL               0x0004u
#define ERW_REG_STATUS             0x0008u
#define ERW_REG_OFFSET             0x000Cu
#define ERW_REG_FRAME_TIMEOUT      0x0010u
#define ERW_REG_IRQ_STATUS         0x0014u
#define ERW_REG_IRQ_ENABLE         0x0018u
#define ERW_REG_ERR_INFO           0x001Cu
#define ERW_REG_FATAL_INFO         0x0020u
#define ERW_REG_HARQ_STATUS        0x0024u
#define ERW_REG_HARQ_CLEAR         0x0028u
#define ERW_REG_CNT_FRAMES         0x0080u
#define ERW_REG_CNT_ITERS          0x0084u
#define ERW_REG_CNT_FAILS          0x0088u
#define ERW_REG_CNT_LAT_MAX        0x008Cu
#define ERW_REG_CNT_DROPS          0x0090u
#define ERW_REG_CNT_ERRORS         0x0094u
#define ERW_REG_CNT_STOP_STALL     0x0098u
#define ERW_REG_CNT_STOP_THRESHOLD 0x009Cu
#define ERW_REG_CNT_STOP_FROZEN    0x00A0u

/* Early-termination rule sets 1 to 3 */
#define ERW_NUM_ET_SETS            3u
#define ERW_REG_ET_SET(s)          (0x00B0u + 4u * ((uint32_t)(s) - 1u))
#define ERW_REG_ET_SET1            0x00B0u
#define ERW_REG_ET_SET2            0x00B4u
#define ERW_REG_ET_SET3            0x00B8u

/* Rings 0 to 2 hold descriptors, ring 3 completion records */
#define ERW_RING_URGENT            0u
#define ERW_RING_NORMAL            1u
#define ERW_RING_BACKGROUND        2u
#define ERW_RING_CPL               3u
#define ERW_NUM_DESC_RINGS         3u

#define ERW_REG_RING_BASE(r)       (0x0040u + 0x10u * (uint32_t)(r))
#define ERW_REG_RING_SIZE(r)       (0x0044u + 0x10u * (uint32_t)(r))
#define ERW_REG_RING_HEAD(r)       (0x0048u + 0x10u * (uint32_t)(r))
#define ERW_REG_RING_TAIL(r)       (0x004Cu + 0x10u * (uint32_t)(r))

/* =============================================================================
 * Register fields
 * ============================================================================= */

#define ERW_ID_MAGIC_SHIFT        24u
#define ERW_ID_MAGIC_MASK         0xFF000000u
#define ERW_ID_MAGIC              0xE7u
#define ERW_ID_VERSION_SHIFT      16u
#define ERW_ID_VERSION_MASK       0x00FF0000u
#define ERW_ID_MAJOR_SHIFT        20u
#define ERW_ID_MAJOR_MASK         0x00F00000u
#define ERW_ID_MINOR_SHIFT        16u
#define ERW_ID_MINOR_MASK         0x000F0000u
#define ERW_ID_VERSION            0x11u
#define ERW_ID_HAS_GF32           0x00000001u
#define ERW_ID_HAS_HARQ           0x00000002u
#define ERW_ID_HAS_ENC            0x00000004u

#define ERW_CTRL_ENABLE           0x00000001u

#define ERW_STATUS_HALTED         0x00000001u
#define ERW_STATUS_IDLE           0x00000002u
#define ERW_STATUS_CTX_BUSY_SHIFT 2u
#define ERW_STATUS_CTX_BUSY_MASK  0x0000000Cu

#define ERW_OFFSET_MASK           0x0000003Fu
#define ERW_OFFSET_RESET          1u

#define ERW_FRAME_TIMEOUT_MASK    0x00FFFFFFu
#define ERW_FRAME_TIMEOUT_RESET   65536u

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define ERW_IRQ_CPL               0x00000001u
#define ERW_IRQ_ERR               0x00000002u
#define ERW_IRQ_FAIL              0x00000004u
#define ERW_IRQ_DROP              0x00000008u
#define ERW_IRQ_FATAL             0x00000010u
#define ERW_IRQ_CODE              0x00000020u
#define ERW_IRQ_ALL               0x0000003Fu

#define ERW_ERR_INFO_STATUS_SHIFT 0u
#define ERW_ERR_INFO_STATUS_MASK  0x000000FFu
#define ERW_ERR_INFO_SLOT_SHIFT   8u
#define ERW_ERR_INFO_SLOT_MASK    0x00000F00u
#define ERW_ERR_INFO_SEQ_SHIFT    12u
#define ERW_ERR_INFO_SEQ_MASK     0x0000F000u

#define ERW_FATAL_INFO_WRITE      0x00000001u
#define ERW_FATAL_INFO_RING_SHIFT 1u
#define ERW_FATAL_INFO_RING_MASK  0x00000006u
#define ERW_FATAL_INFO_RESP_SHIFT 4u
#define ERW_FATAL_INFO_RESP_MASK  0x00000030u

/* HARQ_STATUS and HARQ_CLEAR, one bit per decode slot */
#define ERW_NUM_HARQ_PROC         8u
#define ERW_HARQ_VALID_SHIFT      0u
#define ERW_HARQ_VALID_MASK       0x000000FFu
#define ERW_HARQ_READY_SHIFT      8u
#define ERW_HARQ_READY_MASK       0x0000FF00u
#define ERW_HARQ_CLEAR_MASK       0x000000FFu

/* ET_SET fields, a rule is off while its field is 0 */
#define ERW_ET_SET_STALL_WINDOW_SHIFT    0u
#define ERW_ET_SET_STALL_WINDOW_MASK     0x0000000Fu
#define ERW_ET_SET_FROZEN_COUNT_SHIFT    4u
#define ERW_ET_SET_FROZEN_COUNT_MASK     0x000000F0u
#define ERW_ET_SET_THRESHOLD_ITER_SHIFT  8u
#define ERW_ET_SET_THRESHOLD_ITER_MASK   0x00001F00u
#define ERW_ET_SET_THRESHOLD_COUNT_SHIFT 16u
#define ERW_ET_SET_THRESHOLD_COUNT_MASK  0x03FF0000u

#define ERW_ET_SET_WORD(window, frozen, iter, count)                                          \
  ((((uint32_t)(window) << ERW_ET_SET_STALL_WINDOW_SHIFT) & ERW_ET_SET_STALL_WINDOW_MASK) |    \
   (((uint32_t)(frozen) << ERW_ET_SET_FROZEN_COUNT_SHIFT) & ERW_ET_SET_FROZEN_COUNT_MASK) |    \
   (((uint32_t)(iter) << ERW_ET_SET_THRESHOLD_ITER_SHIFT) & ERW_ET_SET_THRESHOLD_ITER_MASK) |  \
   (((uint32_t)(count) << ERW_ET_SET_THRESHOLD_COUNT_SHIFT) & ERW_ET_SET_THRESHOLD_COUNT_MASK))

#define ERW_RING_BASE_MASK        0xFFFFFFF0u
#define ERW_RING_PTR_MASK         0x0000FFFFu
#define ERW_RING_SIZE_MIN         2u
#define ERW_RING_SIZE_MAX         65535u
#define ERW_RING_ENTRY_BYTES      16u

/* =============================================================================
 * Code table window
 * ============================================================================= */

#define ERW_NUM_CODES             16u
#define ERW_CODE_MAX_ROWS         6u
#define ERW_CODE_MAX_COLS         32u

#define ERW_CODE_HDR(c)           (0x4000u + 0x400u * (uint32_t)(c))
#define ERW_CODE_CMD(c)           (0x4004u + 0x400u * (uint32_t)(c))
#define ERW_CODE_BLK(c, l, j) \
  (0x4100u + 0x400u * (uint32_t)(c) + 4u * (32u * (uint32_t)(l) + (uint32_t)(j)))

#define ERW_CODE_HDR_Q32          0x00000001u
#define ERW_CODE_HDR_Z_SHIFT      8u
#define ERW_CODE_HDR_Z_MASK       0x0000FF00u
#define ERW_CODE_HDR_NB_SHIFT     16u
#define ERW_CODE_HDR_NB_MASK      0x003F0000u
#define ERW_CODE_HDR_MB_SHIFT     24u
#define ERW_CODE_HDR_MB_MASK      0x07000000u

#define ERW_CODE_HDR_WORD(q32, z, nb, mb)                                        \
  (((q32) ? ERW_CODE_HDR_Q32 : 0u) |                                             \
   (((uint32_t)(z) << ERW_CODE_HDR_Z_SHIFT) & ERW_CODE_HDR_Z_MASK) |             \
   (((uint32_t)(nb) << ERW_CODE_HDR_NB_SHIFT) & ERW_CODE_HDR_NB_MASK) |          \
   (((uint32_t)(mb) << ERW_CODE_HDR_MB_SHIFT) & ERW_CODE_HDR_MB_MASK))

/* CODE_CMD: write COMMIT, read the status bits */
#define ERW_CODE_CMD_COMMIT       0x00000001u
#define ERW_CODE_CMD_VALID        0x00000001u
#define ERW_CODE_CMD_LOCKED       0x00000002u
#define ERW_CODE_CMD_REFUSED      0x00000004u

#define ERW_CODE_BLK_SHIFT_SHIFT  0u
#define ERW_CODE_BLK_SHIFT_MASK   0x000000FFu
#define ERW_CODE_BLK_COEF_SHIFT   8u
#define ERW_CODE_BLK_COEF_MASK    0x00001F00u
#define ERW_CODE_BLK_PRESENT      0x00008000u

#define ERW_CODE_BLK_WORD(shift, coef)                                           \
  (ERW_CODE_BLK_PRESENT |                                                        \
   (((uint32_t)(coef) << ERW_CODE_BLK_COEF_SHIFT) & ERW_CODE_BLK_COEF_MASK) |    \
   (((uint32_t)(shift) << ERW_CODE_BLK_SHIFT_SHIFT) & ERW_CODE_BLK_SHIFT_MASK))

/* =============================================================================
 * Descriptor, 16 bytes little-endian
 * ============================================================================= */

struct erw_desc {
  uint32_t tag;
  uint8_t  slot_seq;   /* [3:0] slot, [7:4] seq */
  uint8_t  code_flags; /* [3:0] code, [4] encode, [5] harq_combine, [6] et_disable */
  uint8_t  nc_set;     /* [1:0] deviations per configuration, 1 or 2, [3:2] et_set */
  uint8_t  cap;        /* [4:0] iteration cap, 1 to 31 */
  uint16_t e;
  uint16_t k0;
  uint16_t s;
  uint16_t p;
};

#define ERW_DESC_SLOT_MASK         0x0Fu
#define ERW_DESC_SEQ_SHIFT         4u
#define ERW_DESC_SEQ_MASK          0xF0u
#define ERW_DESC_CODE_MASK         0x0Fu
#define ERW_DESC_ENCODE            0x10u
#define ERW_DESC_HARQ_COMBINE      0x20u
#define ERW_DESC_ET_DISABLE        0x40u
#define ERW_DESC_NC_MASK           0x03u
#define ERW_DESC_ET_SET_SHIFT      2u
#define ERW_DESC_ET_SET_MASK       0x0Cu
#define ERW_DESC_CAP_MASK          0x1Fu

#define ERW_DESC_SLOT_SEQ(slot, seq) \
  ((uint8_t)(((uint32_t)(slot) & ERW_DESC_SLOT_MASK) | \
             (((uint32_t)(seq) << ERW_DESC_SEQ_SHIFT) & ERW_DESC_SEQ_MASK)))

/* =============================================================================
 * Completion record, 16 bytes little-endian
 * ============================================================================= */

struct erw_cpl {
  uint32_t tag;
  uint8_t  status;
  uint8_t  slot_seq;   /* [3:0] slot, [7:4] seq */
  uint8_t  iter_flags; /* [4:0] iterations, [5] unsat, [6] harq_reset, [7] reserved, 0 */
  uint8_t  rule;       /* [1:0] rule that stopped the decode, [7:2] reserved, 0 */
  uint32_t latency;
  uint16_t u_last;     /* [9:0] unsatisfied checks of the last iteration */
  uint16_t rsvd1;
};

#define ERW_CPL_SLOT_MASK          0x0Fu
#define ERW_CPL_SEQ_SHIFT          4u
#define ERW_CPL_SEQ_MASK           0xF0u
#define ERW_CPL_ITERS_MASK         0x1Fu
#define ERW_CPL_UNSAT              0x20u
#define ERW_CPL_HARQ_RESET         0x40u
#define ERW_CPL_RULE_MASK          0x03u
#define ERW_CPL_U_LAST_MASK        0x03FFu

/* =============================================================================
 * Status codes
 * ============================================================================= */

enum erw_status {
  ERW_ST_OK             = 0,
  ERW_ST_DECODE_FAIL    = 1,
  ERW_ST_DESC_INVALID   = 2,
  ERW_ST_FRAME_LENGTH   = 3,
  ERW_ST_FRAME_MISSING  = 4,
  ERW_ST_PREEMPTED      = 5,
  ERW_ST_STOP_STALL     = 6,
  ERW_ST_STOP_THRESHOLD = 7,
  ERW_ST_STOP_FROZEN    = 8
};

/* Rule field of the completion record */
enum erw_rule {
  ERW_RULE_NONE      = 0,
  ERW_RULE_STALL     = 1,
  ERW_RULE_THRESHOLD = 2,
  ERW_RULE_FROZEN    = 3
};

#if defined(__cplusplus) && __cplusplus >= 201103L
static_assert(sizeof(struct erw_desc) == 16, "descriptor is one 16-byte beat");
static_assert(sizeof(struct erw_cpl) == 16, "completion record is one 16-byte beat");
#elif defined(__STDC_VERSION__) && __STDC_VERSION__ >= 201112L
_Static_assert(sizeof(struct erw_desc) == 16, "descriptor is one 16-byte beat");
_Static_assert(sizeof(struct erw_cpl) == 16, "completion record is one 16-byte beat");
#endif

#endif /* ERW_REGS_H */
