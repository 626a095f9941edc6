/* Bukavu-NoC register map */

#ifndef BK_REGS_H
#define BK_REGS_H

#include <stdint.h>

/* Window select in address bits 19:18 */
#define BK_WINDOW_SHIFT        18u
#define BK_WINDOW_GLOBAL       0u
#define BK_WINDOW_ROUTER       1u
#define BK_GLOBAL_BASE         (BK_WINDOW_GLOBAL << BK_WINDOW_SHIFT)

/* Router windows: y in bits 17:14, x in bits 13:10, offset in bits 9:0 */
#define BK_RTR_Y_SHIFT         14u
#define BK_RTR_X_SHIFT         10u
#define BK_RTR_SIZE            0x400u
#define BK_RTR_BASE(x, y) \
  ((BK_WINDOW_ROUTER << BK_WINDOW_SHIFT) | ((uint32_t)(y) << BK_RTR_Y_SHIFT) | \
   ((uint32_t)(x) << BK_RTR_X_SHIFT))

/* Global window offsets */
#define BK_ID_OFFSET           0x000u
#define BK_BUILD0_OFFSET       0x004u
#define BK_BUILD1_OFFSET       0x008u
#define BK_EPOCH_OFFSET        0x00Cu
#define BK_SCRATCH_OFFSET      0x010u
#define BK_DRAIN_OFFSET        0x014u

/* ID */
#define BK_ID_VALUE            0x424B0100u

/* BUILD0 fields */
#define BK_BUILD0_COLS_SHIFT   0u
#define BK_BUILD0_COLS_MASK    0x1Fu
#define BK_BUILD0_ROWS_SHIFT   8u
#define BK_BUILD0_ROWS_MASK    0x1Fu
#define BK_BUILD0_DEPTH_SHIFT  16u
#define BK_BUILD0_DEPTH_MASK   0x1Fu

/* BUILD1 fields */
#define BK_BUILD1_FLIT_W_SHIFT   0u
#define BK_BUILD1_FLIT_W_MASK    0x3FFu
#define BK_BUILD1_MAX_LEN_SHIFT  16u
#define BK_BUILD1_MAX_LEN_MASK   0x1Fu
#define BK_BUILD1_RECORDS_SHIFT  24u
#define BK_BUILD1_RECORDS_MASK   0xFu

/* EPOCH fields */
#define BK_EPOCH_PHASE_SHIFT   0u
#define BK_EPOCH_PHASE_MASK    0xFu
#define BK_EPOCH_TIMEOUT_SHIFT 8u
#define BK_EPOCH_TIMEOUT_MASK  0x1u
#define BK_EPOCH_COUNT_SHIFT   16u
#define BK_EPOCH_COUNT_MASK    0xFFFFu

/* DRAIN fields */
#define BK_DRAIN_TILE_SHIFT    0u
#define BK_DRAIN_TILE_MASK     0xFFu
#define BK_DRAIN_BUSY_SHIFT    8u
#define BK_DRAIN_BUSY_MASK     0x1u

/* Epoch phases */
#define BK_PHASE_BOOT          0u
#define BK_PHASE_FORM          1u
#define BK_PHASE_CLASS         2u
#define BK_PHASE_EXTEND        3u
#define BK_PHASE_MAP           4u
#define BK_PHASE_RESUME        5u
#define BK_PHASE_RUN           6u
#define BK_PHASE_PAUSE         7u
#define BK_PHASE_DRAIN         8u
#define BK_PHASE_CUT           9u
#define BK_PHASE_JOIN          10u

/* Router window offsets */
#define BK_RTR_STATUS_OFFSET       0x000u
#define BK_RTR_TURN_OFFSET         0x004u
#define BK_RTR_BEAD_OFFSET         0x008u
#define BK_RTR_REC0_OFFSET         0x010u
#define BK_RTR_BOX0_OFFSET         0x014u
#define BK_RTR_REC1_OFFSET         0x018u
#define BK_RTR_BOX1_OFFSET         0x01Cu
#define BK_RTR_CTRL_OFFSET         0x040u
#define BK_RTR_FLITS_NORTH_OFFSET  0x080u
#define BK_RTR_FLITS_EAST_OFFSET   0x084u
#define BK_RTR_FLITS_SOUTH_OFFSET  0x088u
#define BK_RTR_FLITS_WEST_OFFSET   0x08Cu
#define BK_RTR_FLITS_LOCAL_OFFSET  0x090u
#define BK_RTR_INJECTED_OFFSET     0x094u
#define BK_RTR_EJECTED_OFFSET      0x098u
#define BK_RTR_REFUSED_OFFSET      0x09Cu
#define BK_RTR_MISMATCH_OFFSET     0x0A0u
#define BK_RTR_BEAD_MOVES_OFFSET   0x0A4u

/* STATUS fields */
#define BK_RTR_STATUS_ENABLED_SHIFT     0u
#define BK_RTR_STATUS_ENABLED_MASK      0x1u
#define BK_RTR_STATUS_HARVESTED_SHIFT   1u
#define BK_RTR_STATUS_HARVESTED_MASK    0x1u
#define BK_RTR_STATUS_RETIRED_SHIFT     2u
#define BK_RTR_STATUS_RETIRED_MASK      0x1u
#define BK_RTR_STATUS_SACRIFICED_SHIFT  3u
#define BK_RTR_STATUS_SACRIFICED_MASK   0x1u
#define BK_RTR_STATUS_CONN_SHIFT        4u
#define BK_RTR_STATUS_CONN_MASK         0xFu
#define BK_RTR_STATUS_X_SHIFT           16u
#define BK_RTR_STATUS_X_MASK            0xFu
#define BK_RTR_STATUS_Y_SHIFT           20u
#define BK_RTR_STATUS_Y_MASK            0xFu

/* TURN fields */
#define BK_RTR_TURN_MASK_SHIFT          0u
#define BK_RTR_TURN_MASK_MASK           0xFu
#define BK_RTR_TURN_PERM_SHIFT          4u
#define BK_RTR_TURN_PERM_MASK           0xFu
#define BK_RTR_TURN_LBDR_LEFT_SHIFT     8u
#define BK_RTR_TURN_LBDR_LEFT_MASK      0xFu
#define BK_RTR_TURN_LBDR_RIGHT_SHIFT    12u
#define BK_RTR_TURN_LBDR_RIGHT_MASK     0xFu

/* BEAD fields */
#define BK_RTR_BEAD_CW_SHIFT            0u
#define BK_RTR_BEAD_CW_MASK             0x3u
#define BK_RTR_BEAD_CCW_SHIFT           4u
#define BK_RTR_BEAD_CCW_MASK            0x3u
#define BK_RTR_BEAD_CW_STOP_UP_SHIFT    8u
#define BK_RTR_BEAD_CW_STOP_UP_MASK     0x1u
#define BK_RTR_BEAD_CW_STOP_DOWN_SHIFT  9u
#define BK_RTR_BEAD_CW_STOP_DOWN_MASK   0x1u
#define BK_RTR_BEAD_CCW_STOP_UP_SHIFT   10u
#define BK_RTR_BEAD_CCW_STOP_UP_MASK    0x1u
#define BK_RTR_BEAD_CCW_STOP_DOWN_SHIFT 11u
#define BK_RTR_BEAD_CCW_STOP_DOWN_MASK  0x1u

/* REC0 and REC1 fields */
#define BK_RTR_REC0_TYPE_SHIFT          0u
#define BK_RTR_REC0_TYPE_MASK           0xFu
#define BK_RTR_REC0_POS_SHIFT           4u
#define BK_RTR_REC0_POS_MASK            0xFu
#define BK_RTR_REC0_EXT_SOUTH_SHIFT     8u
#define BK_RTR_REC0_EXT_SOUTH_MASK      0x1u
#define BK_RTR_REC0_EXT_NORTH_SHIFT     9u
#define BK_RTR_REC0_EXT_NORTH_MASK      0x1u
#define BK_RTR_REC0_REF_ROW_SHIFT       12u
#define BK_RTR_REC0_REF_ROW_MASK        0xFu
#define BK_RTR_REC0_VALID_SHIFT         31u
#define BK_RTR_REC0_VALID_MASK          0x1u

/* BOX0 and BOX1 fields */
#define BK_RTR_BOX0_LOW_X_SHIFT         0u
#define BK_RTR_BOX0_LOW_X_MASK          0xFu
#define BK_RTR_BOX0_LOW_Y_SHIFT         4u
#define BK_RTR_BOX0_LOW_Y_MASK          0xFu
#define BK_RTR_BOX0_HIGH_X_SHIFT        8u
#define BK_RTR_BOX0_HIGH_X_MASK         0xFu
#define BK_RTR_BOX0_HIGH_Y_SHIFT        12u
#define BK_RTR_BOX0_HIGH_Y_MASK         0xFu

/* CTRL fields */
#define BK_RTR_CTRL_CLEAR_SHIFT         0u
#define BK_RTR_CTRL_CLEAR_MASK          0x1u
#define BK_RTR_CTRL_FREEZE_SHIFT        1u
#define BK_RTR_CTRL_FREEZE_MASK         0x1u

/* Error response codes */
#define BK_ERR_DST_OUTSIDE     1u
#define BK_ERR_DST_DISABLED    2u
#define BK_ERR_SRC_DISABLED    3u
#define BK_ERR_LEN_INVALID     4u
#define BK_ERR_LEN_MISMATCH    5u

/* AXI top: window select in address bits 21:20 */
#define BK_AXI_WINDOW_SHIFT      20u
#define BK_AXI_WINDOW_REQ_MESH   0u
#define BK_AXI_WINDOW_RSP_MESH   1u
#define BK_AXI_WINDOW_NI         2u

/* Interface windows: y in bits 17:14, x in bits 13:10, offset in bits 9:0 */
#define BK_NI_Y_SHIFT            14u
#define BK_NI_X_SHIFT            10u
#define BK_NI_SIZE               0x400u
#define BK_NI_BASE(x, y) \
  ((BK_AXI_WINDOW_NI << BK_AXI_WINDOW_SHIFT) | ((uint32_t)(y) << BK_NI_Y_SHIFT) | \
   ((uint32_t)(x) << BK_NI_X_SHIFT))

/* Destination as {y, x}, as in DEAD and RELEASE */
#define BK_NI_TILE_X_SHIFT       0u
#define BK_NI_TILE_Y_SHIFT       4u
#define BK_NI_TILE(x, y)         (((uint32_t)(y) << BK_NI_TILE_Y_SHIFT) | (uint32_t)(x))

/* Interface window offsets */
#define BK_NI_BUILD_OFFSET             0x000u
#define BK_NI_INIT_TIMEOUT_OFFSET      0x004u
#define BK_NI_TGT_TIMEOUT_OFFSET       0x008u
#define BK_NI_PRESCALE_OFFSET          0x00Cu
#define BK_NI_DEAD_OFFSET              0x010u
#define BK_NI_DEAD_CLEAR_OFFSET        0x014u
#define BK_NI_RELEASE_OFFSET           0x018u
#define BK_NI_ISOLATION_OFFSET         0x01Cu
#define BK_NI_IRQ_STATUS_OFFSET        0x020u
#define BK_NI_IRQ_ENABLE_OFFSET        0x024u
#define BK_NI_STATE_OFFSET             0x028u
#define BK_NI_REQUESTS_OFFSET          0x040u
#define BK_NI_RESPONSES_OFFSET         0x044u
#define BK_NI_REFUSALS_OFFSET          0x048u
#define BK_NI_INIT_TIMEOUTS_OFFSET     0x04Cu
#define BK_NI_TGT_TIMEOUTS_OFFSET      0x050u
#define BK_NI_LATE_DROPS_OFFSET        0x054u
#define BK_NI_ISOLATED_REQS_OFFSET     0x058u
#define BK_NI_RELEASE_REFUSALS_OFFSET  0x05Cu

/* BUILD fields */
#define BK_NI_BUILD_NI_SLOTS_SHIFT         0u
#define BK_NI_BUILD_NI_SLOTS_MASK          0x3Fu
#define BK_NI_BUILD_ROB_BLOCKS_SHIFT       6u
#define BK_NI_BUILD_ROB_BLOCKS_MASK        0x3Fu
#define BK_NI_BUILD_TGT_SLOTS_SHIFT        12u
#define BK_NI_BUILD_TGT_SLOTS_MASK         0x3Fu
#define BK_NI_BUILD_W_BLOCKS_SHIFT         18u
#define BK_NI_BUILD_W_BLOCKS_MASK          0xFu
#define BK_NI_BUILD_TGT_READ_BLOCKS_SHIFT  22u
#define BK_NI_BUILD_TGT_READ_BLOCKS_MASK   0x1Fu
#define BK_NI_BUILD_ID_W_SHIFT             27u
#define BK_NI_BUILD_ID_W_MASK              0xFu

/* INIT_TIMEOUT, TGT_TIMEOUT and PRESCALE fields */
#define BK_NI_INIT_TIMEOUT_VALUE_SHIFT     0u
#define BK_NI_INIT_TIMEOUT_VALUE_MASK      0xFFFFu
#define BK_NI_TGT_TIMEOUT_VALUE_SHIFT      0u
#define BK_NI_TGT_TIMEOUT_VALUE_MASK       0xFFFFu
#define BK_NI_PRESCALE_VALUE_SHIFT         0u
#define BK_NI_PRESCALE_VALUE_MASK          0xFFFFu

/* DEAD entries, four of them */
#define BK_NI_DEAD_ENTRIES                 4u
#define BK_NI_DEAD_ENTRY_SHIFT(i)          (8u * (uint32_t)(i))
#define BK_NI_DEAD_ENTRY_MASK              0xFFu

/* DEAD_CLEAR fields */
#define BK_NI_DEAD_CLEAR_VALID_SHIFT       0u
#define BK_NI_DEAD_CLEAR_VALID_MASK        0xFu
#define BK_NI_DEAD_CLEAR_OVERFLOW_SHIFT    4u
#define BK_NI_DEAD_CLEAR_OVERFLOW_MASK     0x1u

/* RELEASE fields */
#define BK_NI_RELEASE_TILE_SHIFT           0u
#define BK_NI_RELEASE_TILE_MASK            0xFFu

/* ISOLATION fields and causes */
#define BK_NI_ISOLATION_ISOLATED_SHIFT     0u
#define BK_NI_ISOLATION_ISOLATED_MASK      0x1u
#define BK_NI_ISOLATION_CAUSE_SHIFT        1u
#define BK_NI_ISOLATION_CAUSE_MASK         0x7u
#define BK_NI_ISO_CAUSE_AWREADY            1u
#define BK_NI_ISO_CAUSE_WREADY             2u
#define BK_NI_ISO_CAUSE_ARREADY            3u
#define BK_NI_ISO_CAUSE_FULL               4u

/* IRQ_STATUS fields, also the bits of IRQ_ENABLE */
#define BK_NI_IRQ_STATUS_INIT_TIMEOUT_SHIFT   0u
#define BK_NI_IRQ_STATUS_INIT_TIMEOUT_MASK    0x1u
#define BK_NI_IRQ_STATUS_TGT_TIMEOUT_SHIFT    1u
#define BK_NI_IRQ_STATUS_TGT_TIMEOUT_MASK     0x1u
#define BK_NI_IRQ_STATUS_ISOLATION_SHIFT      2u
#define BK_NI_IRQ_STATUS_ISOLATION_MASK       0x1u
#define BK_NI_IRQ_STATUS_DEAD_OVERFLOW_SHIFT  3u
#define BK_NI_IRQ_STATUS_DEAD_OVERFLOW_MASK   0x1u
#define BK_NI_IRQ_STATUS_LATE_DROP_SHIFT      4u
#define BK_NI_IRQ_STATUS_LATE_DROP_MASK       0x1u

/* STATE fields and reset value */
#define BK_NI_STATE_INIT_IDLE_SHIFT        0u
#define BK_NI_STATE_INIT_IDLE_MASK         0x1u
#define BK_NI_STATE_TGT_IDLE_SHIFT         1u
#define BK_NI_STATE_TGT_IDLE_MASK          0x1u
#define BK_NI_STATE_RELEASE_WAITING_SHIFT  2u
#define BK_NI_STATE_RELEASE_WAITING_MASK   0x1u
#define BK_NI_STATE_DRAINED_SHIFT          3u
#define BK_NI_STATE_DRAINED_MASK           0x1u
#define BK_NI_STATE_RESET                  0xBu

/* Field access */
#define BK_FIELD_GET(value, reg, field) \
  (((value) >> BK_##reg##_##field##_SHIFT) & BK_##reg##_##field##_MASK)

#endif
