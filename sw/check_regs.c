#include "macon_bist_regs.h"

// A field mask must be one run of bits that starts at its shift.
#define FIELD_OK(mask, shift) \
    ((((mask) >> (shift)) & 1u) != 0u && \
     ((((mask) >> (shift)) & (((mask) >> (shift)) + 1u)) == 0u))
#define CHECK_FIELD(name) \
    _Static_assert(FIELD_OK(name##_MASK, name##_SHIFT), #name)

// WINDOWS
_Static_assert(MB_WIN_BASE(MB_WIN_REG) == MB_REG_BASE, "REG base");
_Static_assert(MB_WIN_BASE(MB_WIN_SEQ) == MB_SEQ_BASE, "SEQ base");
_Static_assert(MB_WIN_BASE(MB_WIN_FLT) == MB_FLT_BASE, "FLT base");
_Static_assert(MB_WIN_BASE(MB_WIN_SUP) == MB_SUP_BASE, "SUP base");
_Static_assert(MB_WIN_BASE(MB_WIN_CLK) == MB_CLK_BASE, "CLK base");
_Static_assert(MB_WIN_BASE(MB_WIN_MBIST) == MB_MBIST_BASE, "MBIST base");
_Static_assert(MB_WIN_BASE(MB_WIN_LBIST) == MB_LBIST_BASE, "LBIST base");
_Static_assert(MB_WIN_BASE(MB_WIN_PM) == MB_PM_BASE, "PM base");
_Static_assert(MB_WIN_BASE(MB_WIN_CRC) == MB_CRC_BASE, "CRC base");
_Static_assert(MB_WIN_BASE(MB_WIN_RTS) == MB_RTS_BASE, "RTS base");
_Static_assert(MB_WIN_BASE(MB_WIN_REP) == MB_REP_BASE, "REP base");
_Static_assert(MB_WIN_REP + 1u == MB_NUM_WIN && MB_REP_BASE == 0xA000u, "last window");

// Highest offsets stay inside their windows
_Static_assert(MB_SUP_RAIL_STAT_OFFSET(7) < MB_WIN_SIZE, "SUP size");
_Static_assert(MB_MBIST_LOG_BITS2_OFFSET(15) == 0x1FCu, "MBIST log end");
_Static_assert(MB_LBIST_RECORD_OFFSET(63) == 0x1FCu, "LBIST record end");
_Static_assert(MB_RTS_AGE_OFFSET(31) == 0x17Cu, "RTS age end");
_Static_assert(MB_REP_COLS_OFFSET(15) == 0x17Cu, "REP entry end");

// Register arrays do not overlap
_Static_assert(MB_REG_STAGE_OFFSET(MB_STG_IMG) < MB_REG_PREV_RUN_OFFSET, "bank");
_Static_assert(MB_SUP_RAIL_PARENT_OFFSET(7) < MB_SUP_RAIL_STAT_OFFSET(0), "rails");
_Static_assert(MB_LBIST_CHAIN_LEN_OFFSET(3) < MB_LBIST_SEG_DESC_OFFSET(0), "chains");
_Static_assert(MB_LBIST_SEG_DESC_OFFSET(3) < MB_LBIST_LANE_OFFSET(0), "segments");
_Static_assert(MB_MBIST_UCODE_OFFSET(7) < MB_MBIST_LOG_STAT_OFFSET, "microcode");
_Static_assert(MB_PM_SEED_OFFSET(15) < MB_PM_GOLDEN_LO_OFFSET(0), "seeds");
_Static_assert(MB_PM_GOLDEN_HI_OFFSET(15) < MB_PM_XMASK_LO_OFFSET(0), "goldens");
_Static_assert(MB_PM_XMASK_HI_OFFSET(15) < MB_PM_SIG_LO_OFFSET(0), "X-masks");
_Static_assert(MB_RTS_MEM_STATE_OFFSET(15) < MB_RTS_AGE_OFFSET(0), "memory states");

// WINDOW 0
_Static_assert(MB_REG_RUN_CTRL_OFFSET == 0x004u, "RUN_CTRL");
_Static_assert(MB_REG_STAGE_OFFSET(MB_STG_SUP) == 0x120u, "STAGE0");
_Static_assert(MB_REG_PREV_STAGE_OFFSET(MB_STG_IMG) == 0x170u, "PREV_STAGE4");
_Static_assert(MB_REG_ID_RESET_LARGE ==
               ((MB_REG_ID_MAGIC_VALUE << MB_REG_ID_MAGIC_SHIFT) |
                (MB_REG_ID_REV_VALUE << MB_REG_ID_REV_SHIFT) | MB_BUILD_LARGE), "ID");
_Static_assert((MB_REG_RUN_CTRL_KEY_MASK & MB_REG_RUN_CTRL_TARGET_MASK) == 0u &&
               (MB_REG_RUN_CTRL_TARGET_MASK & MB_REG_RUN_CTRL_MODE_MASK) == 0u,
               "RUN_CTRL fields");
_Static_assert((MB_REG_RUN_CTRL_MODE_MASK >> MB_REG_RUN_CTRL_MODE_SHIFT) ==
               (0xFFu >> MB_REG_RUN_CTRL_MODE_WORD_LSB), "MODE width");
_Static_assert(MB_REG_IRQ_EN_EN_MASK == MB_REG_STATUS_EVENTS_MASK, "IRQ_EN");
CHECK_FIELD(MB_REG_RUN_CTRL_KEY);
CHECK_FIELD(MB_REG_RUN_CTRL_TARGET);
CHECK_FIELD(MB_REG_RUN_CTRL_MODE);
CHECK_FIELD(MB_REG_RUN_CUR_STAGE);
CHECK_FIELD(MB_REG_ABORT_STAGE);
CHECK_FIELD(MB_REG_STATUS_SW_PORT);
CHECK_FIELD(MB_REG_RUN_PORT);
CHECK_FIELD(MB_REG_PREV_RUN_PORT);
_Static_assert(MB_REG_RUN_PORT_MASK == MB_REG_PREV_RUN_PORT_MASK &&
               (MB_REG_RUN_PORT_MASK >> MB_REG_RUN_PORT_SHIFT) >= MB_RUN_PORT_JTAG, "PORT");
_Static_assert((MB_REG_STATUS_LEVELS_MASK & MB_REG_STATUS_EVENTS_MASK) == 0u &&
               (MB_REG_STATUS_SW_PORT_MASK & ~MB_REG_STATUS_LEVELS_MASK) == 0u, "STATUS levels");

// Keys and fatal sources
_Static_assert(MB_KEY_START == 0xAu, "run key");
_Static_assert((MB_REG_RUN_CTRL_KEY_MASK >> MB_REG_RUN_CTRL_KEY_SHIFT) >= MB_KEY_START, "key width");
_Static_assert(MB_SRC_FATAL ==
               ((1u << MB_SRC_WDOG) | (1u << MB_SRC_SUP) | (1u << MB_SRC_CLK) |
                (1u << MB_SRC_MEM) | (1u << MB_SRC_LOGIC) | (1u << MB_SRC_SELFCHK) |
                (1u << MB_SRC_IMG)), "fatal sources");
_Static_assert(MB_FLT_SRC_MASK == (1u << MB_NUM_SRC) - 1u, "source bits");

// Stage record and result word
CHECK_FIELD(MB_RECORD_STATUS);
CHECK_FIELD(MB_RECORD_UNIT);
CHECK_FIELD(MB_RECORD_CODE);
CHECK_FIELD(MB_RECORD_ITEM);
CHECK_FIELD(MB_RESULT_STATUS);
CHECK_FIELD(MB_RESULT_UNIT);
CHECK_FIELD(MB_RESULT_CODE);
CHECK_FIELD(MB_RESULT_ITEM);
_Static_assert((MB_RECORD_STATUS_MASK | MB_RECORD_UNIT_MASK | MB_RECORD_CODE_MASK |
                MB_RECORD_ITEM_MASK) == 0x00FFFFF7u, "record layout");
_Static_assert(MB_REG_PEND_RECORD_MASK == 0x00FFFFFFu, "pending record");
_Static_assert(MB_REG_FIRST_UNIT_MASK == MB_RECORD_UNIT_MASK &&
               MB_REG_FIRST_CODE_MASK == MB_RECORD_CODE_MASK &&
               MB_REG_FIRST_ITEM_MASK == MB_RECORD_ITEM_MASK, "FIRST layout");
_Static_assert((MB_RESULT_STATUS_MASK | MB_RESULT_UNIT_MASK | MB_RESULT_CODE_MASK |
                MB_RESULT_ITEM_MASK) == (1u << MB_RESULT_WIDTH) - 1u, "result layout");
_Static_assert(MB_CLK_RESULT_MASK == (1u << MB_RESULT_WIDTH) - 1u &&
               MB_MBIST_RESULT_MASK == MB_CLK_RESULT_MASK &&
               MB_LBIST_RESULT_MASK == MB_CLK_RESULT_MASK &&
               MB_RTS_LAST_RESULT_MASK == MB_CLK_RESULT_MASK, "result registers");

// WINDOW 1
_Static_assert(MB_SEQ_STG_PARENT_RESET ==
               ((MB_STG_NONE << MB_SEQ_STG_PARENT_SHIFT(MB_STG_SUP)) |
                (MB_STG_SUP << MB_SEQ_STG_PARENT_SHIFT(MB_STG_CLK)) |
                (MB_STG_CLK << MB_SEQ_STG_PARENT_SHIFT(MB_STG_MEM)) |
                (MB_STG_MEM << MB_SEQ_STG_PARENT_SHIFT(MB_STG_LOGIC)) |
                (MB_STG_CLK << MB_SEQ_STG_PARENT_SHIFT(MB_STG_IMG))), "parents");
_Static_assert(MB_SEQ_STG_PARENT_IMG_SHIFT == MB_SEQ_STG_PARENT_SHIFT(MB_STG_IMG), "IMG parent");
_Static_assert(MB_SEQ_WDOG_OFFSET(MB_STG_IMG) == 0x020u, "WDOG4");
_Static_assert(MB_SEQ_OWNER_ENG_MASK(MB_ENG_CRC) == 0x300u, "OWNER");
_Static_assert((MB_SEQ_STATUS_HUNG_BIT(MB_ENG_MBIST) | MB_SEQ_STATUS_HUNG_BIT(MB_ENG_LBIST) |
                MB_SEQ_STATUS_HUNG_BIT(MB_ENG_CRC)) == MB_SEQ_STATUS_HUNG_MASK, "HUNG");

// WINDOW 2
_Static_assert(MB_FLT_COUNT_SRC_OFFSET(MB_SRC_RTS_PERIOD) == MB_FLT_COUNT_OFFSET(3), "COUNT3");
_Static_assert(MB_FLT_COUNT_SRC_MASK(MB_SRC_RTS_PERIOD) == 0xFF000000u, "count 15");

// WINDOW 3
_Static_assert(MB_SUP_ORDER_RESET_LARGE ==
               ((0u << 0) | (1u << 3) | (2u << 6) | (3u << 9) | (4u << 12) |
                (5u << 15) | (6u << 18) | (7u << 21) |
                (MB_LARGE_NRAIL << MB_SUP_ORDER_COUNT_SHIFT)), "SUP_ORDER large");
_Static_assert(MB_SUP_ORDER_RESET_SMALL ==
               ((MB_SUP_ORDER_RESET_LARGE & ~MB_SUP_ORDER_COUNT_MASK) |
                (MB_SMALL_NRAIL << MB_SUP_ORDER_COUNT_SHIFT)), "SUP_ORDER small");
_Static_assert(MB_SUP_ORDER_ENTRY_MASK(7) == 0x00E00000u, "entry 7");
CHECK_FIELD(MB_SUP_RAIL_STAT_DEV);

// WINDOW 4
_Static_assert(MB_CLK_CTRL_RESET == ((128u << MB_CLK_CTRL_WINDOW_SHIFT) |
                                     (32u << MB_CLK_CTRL_LOSS_SHIFT)), "CTRL");
_Static_assert(MB_CLK_STATE_OFFSET(3) == 0x090u, "STATE3");
_Static_assert(MB_CLK_CFG1_RESET ==
               (MB_CLK_CFG_EN_MASK | MB_CLK_CFG_PEN_MASK | (0u << MB_CLK_CFG_PARENT_SHIFT)),
               "clock 1 parent");
_Static_assert(MB_CLK_EXPECT0_RESET == 96u / 16u * 128u, "clock 0 count");
_Static_assert(MB_CLK_BAND0_RESET == ((38u << MB_CLK_BAND_FAIL_SHIFT) |
                                      (15u << MB_CLK_BAND_DRIFT_SHIFT)), "clock 0 bands");
_Static_assert(MB_CLK_TIMEOUT0_RESET == ((1536u << MB_CLK_TIMEOUT_READY_SHIFT) |
                                         (1024u << MB_CLK_TIMEOUT_LOCK_SHIFT)), "clock 0 timeouts");
CHECK_FIELD(MB_CLK_CTRL_LOSS);
CHECK_FIELD(MB_CLK_STATE_COUNT);

// WINDOW 5
_Static_assert(MB_MBIST_CTRL_RESET == (5u << MB_MBIST_CTRL_UCODE_LEN_SHIFT), "six elements");
_Static_assert(MB_MBIST_WEIGHT_OFFSET(8) == MB_MBIST_WEIGHT1_OFFSET, "WEIGHT1");
_Static_assert(MB_MBIST_UCODE0_RESET ==
               (MB_MBIST_UCODE_OP_WRITE(0) | (1u << MB_MBIST_UCODE_NUM_OPS_SHIFT) |
                (MB_MBIST_DIR_EITHER << MB_MBIST_UCODE_DIR_SHIFT)), "w0");
_Static_assert(MB_MBIST_UCODE1_RESET ==
               (MB_MBIST_UCODE_OP_WRITE(1) | MB_MBIST_UCODE_OP_INVERSE(1) |
                (2u << MB_MBIST_UCODE_NUM_OPS_SHIFT) |
                (MB_MBIST_DIR_UP << MB_MBIST_UCODE_DIR_SHIFT)), "up r0 w1");
_Static_assert(MB_MBIST_UCODE4_RESET ==
               (MB_MBIST_UCODE_OP_INVERSE(0) | MB_MBIST_UCODE_OP_WRITE(1) |
                (2u << MB_MBIST_UCODE_NUM_OPS_SHIFT) |
                (MB_MBIST_DIR_DOWN << MB_MBIST_UCODE_DIR_SHIFT)), "down r1 w0");
CHECK_FIELD(MB_MBIST_LOG_INFO_MEM);

// WINDOWS 6 AND 7
_Static_assert(MB_LBIST_SEG_MASK_RESET ==
               ((0x3u << MB_LBIST_SEG_MASK_POST_SHIFT) |
                (0xCu << MB_LBIST_SEG_MASK_SERVICE_SHIFT) |
                (0x3u << MB_LBIST_SEG_MASK_SW_SHIFT)), "SEG_MASK");
_Static_assert(MB_LBIST_STATUS_W1C_MASK == (0xFFu & ~MB_LBIST_STATUS_BUSY_MASK), "STATUS W1C");
_Static_assert(MB_LBIST_RECORD_RESET_SEG1 ==
               ((256u << MB_LBIST_RECORD_PATTERNS_SHIFT) | (2u << MB_LBIST_RECORD_PRE_SHIFT) |
                (2u << MB_LBIST_RECORD_POST_SHIFT) | MB_LBIST_RECORD_LOC_MASK), "segment 1");
_Static_assert(MB_LBIST_SEG_DESC_RESET(3) ==
               ((24u << MB_LBIST_SEG_DESC_START_SHIFT) | (8u << MB_LBIST_SEG_DESC_COUNT_SHIFT)),
               "segment 3");
CHECK_FIELD(MB_LBIST_RECORD_POST);
CHECK_FIELD(MB_LBIST_LANE_INTERVAL);
_Static_assert(MB_PM_SIG_HI_OFFSET(3) == 0x19Cu, "SIG3");
_Static_assert(MB_PM_GOLDEN_LO_OFFSET(MB_PM_INDEX(3, 3)) == 0x0F8u, "GOLDEN15");

// WINDOW 8
_Static_assert(MB_CRC_IMG_ERR_ADDR_OFFSET == 0x018u, "IMG_ERR_ADDR");
CHECK_FIELD(MB_CRC_IMG_STATUS_STATUS);

// WINDOW 9
_Static_assert(MB_RTS_ITEM_EN_RESET == (MB_RTS_ITEM_EN_DOM_MASK | MB_RTS_ITEM_EN_MEM_MASK), "ITEM_EN");
_Static_assert((1u << MB_RTS_ITEM_MEM(15)) == 0x80000000u, "item 31");
_Static_assert((MB_RTS_DOM_STATE_LANE_MASK >> MB_RTS_DOM_STATE_LANE_SHIFT) ==
               (MB_LBIST_LANE_SEGMENT_MASK | MB_LBIST_LANE_INTERVAL_MASK |
                MB_LBIST_LANE_OWNER_MASK), "lane state");
_Static_assert(MB_RTS_PRESCALE_RESET + 1u == 96000u, "1 ms tick");

// WINDOW 10
_Static_assert(MB_REP_STATE_MASK(15) == 0xC0000000u, "STATE15");
_Static_assert(MB_REP_ROWS_OFFSET(0) > MB_REP_STATE_OFFSET &&
               MB_REP_COLS_OFFSET(0) == MB_REP_ROWS_OFFSET(0) + 4u, "entries");
_Static_assert((MB_REP_STATUS_REPAIRED_MASK | MB_REP_STATUS_CHAIN_FAULT_MASK |
                MB_REP_STATUS_WR_REFUSED_MASK) == MB_REP_STATUS_W1C_MASK, "STATUS W1C");
_Static_assert(MB_REP_CTRL_RESET == MB_REP_CTRL_EN_MASK, "repair on at reset");
_Static_assert(MB_MODE_MB_REPLOAD_MASK >> MB_REG_RUN_CTRL_MODE_WORD_LSB == 0x2u, "MODE bit 1");
CHECK_FIELD(MB_REP_ROWS_ROW0);
CHECK_FIELD(MB_REP_ROWS_ROW1);
CHECK_FIELD(MB_REP_ROWS_ROW1_EN);
CHECK_FIELD(MB_REP_COLS_BIT0);
CHECK_FIELD(MB_REP_COLS_BIT1);
CHECK_FIELD(MB_REP_COLS_COL1_EN);
CHECK_FIELD(MB_REP_STATUS_BUSY);

// JTAG
CHECK_FIELD(MB_JTAG_ACCESS_OP);
CHECK_FIELD(MB_JTAG_ACCESS_ADDR);
CHECK_FIELD(MB_JTAG_ACCESS_DATA);
CHECK_FIELD(MB_JTAG_ACCESS_CLEAR);
_Static_assert((MB_JTAG_ACCESS_OP_MASK | MB_JTAG_ACCESS_ADDR_MASK | MB_JTAG_ACCESS_DATA_MASK |
                MB_JTAG_ACCESS_CLEAR_MASK) == (1ull << MB_JTAG_ACCESS_WIDTH) - 1ull, "ACCESS layout");
_Static_assert(MB_JTAG_ACCESS_ADDR(0xFFFCu) == MB_JTAG_ACCESS_ADDR_MASK, "ACCESS address");
_Static_assert((MB_JTAG_IDCODE_RESET & 1u) == 1u, "IDCODE bit 0");
_Static_assert(MB_JTAG_INS_ACCESS < (1u << MB_JTAG_IR_WIDTH), "IR width");

int main(void)
{
    return 0;
}
