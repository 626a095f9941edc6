/* Bukavu-NoC register map */

#ifndef BK_REGS_H
#define BK_REGS_H

/* Window select in address bits 19:18 */
#define BK_WINDOW_SHIFT        18u
#define BK_WINDOW_GLOBAL       0u
#define BK_WINDOW_ROUTER       1u
#define BK_GLOBAL_BASE         (BK_WINDOW_GLOBAL << BK_WINDOW_SHIFT)

/* Global window offsets */
#define BK_ID_OFFSET           0x000u
#define BK_BUILD0_OFFSET       0x004u
#define BK_BUILD1_OFFSET       0x008u
#define BK_EPOCH_OFFSET        0x00Cu
#define BK_SCRATCH_OFFSET      0x010u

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

/* Epoch phases */
#define BK_PHASE_BOOT          0u
#define BK_PHASE_FORM          1u
#define BK_PHASE_CLASS         2u
#define BK_PHASE_EXTEND        3u
#define BK_PHASE_MAP           4u
#define BK_PHASE_RESUME        5u
#define BK_PHASE_RUN           6u
#define BK_PHASE_CUT           9u
#define BK_PHASE_JOIN          10u

/* Error response codes */
#define BK_ERR_DST_OUTSIDE     1u
#define BK_ERR_DST_DISABLED    2u
#define BK_ERR_SRC_DISABLED    3u
#define BK_ERR_LEN_INVALID     4u
#define BK_ERR_LEN_MISMATCH    5u

/* Field access */
#define BK_FIELD_GET(value, reg, field) \
  (((value) >> BK_##reg##_##field##_SHIFT) & BK_##reg##_##field##_MASK)

#endif
