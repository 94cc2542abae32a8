#ifndef MACON_BIST_REGS_H
#define MACON_BIST_REGS_H

// BUILD SIZES

// Build parameter
#define MB_BUILD_LARGE                  0u
#define MB_BUILD_SMALL                  1u

// Large build
#define MB_LARGE_NDOM                   4u
#define MB_LARGE_NCHAIN                 64u
#define MB_LARGE_NMEM                   16u
#define MB_LARGE_NGRP                   4u
#define MB_LARGE_NRAIL                  8u
#define MB_LARGE_NCLK                   4u

// Small build
#define MB_SMALL_NDOM                   1u
#define MB_SMALL_NCHAIN                 16u
#define MB_SMALL_NMEM                   4u
#define MB_SMALL_NGRP                   1u
#define MB_SMALL_NRAIL                  4u
#define MB_SMALL_NCLK                   2u

// Memory geometry
#define MB_MEM_AW                       12u
#define MB_MEM_DW                       64u
#define MB_MEM_WORDS                    4096u

// SHARED CODES

// Units
#define MB_UNIT_NONE                    0x0u
#define MB_UNIT_REG                     0x1u
#define MB_UNIT_SEQ                     0x2u
#define MB_UNIT_FLT                     0x3u
#define MB_UNIT_SUP                     0x4u
#define MB_UNIT_CLK                     0x5u
#define MB_UNIT_MBIST                   0x6u
#define MB_UNIT_LBIST                   0x7u
#define MB_UNIT_CRC                     0x8u
#define MB_UNIT_RTS                     0x9u

// Stages
#define MB_NUM_STAGES                   5u
#define MB_STG_SUP                      0u
#define MB_STG_CLK                      1u
#define MB_STG_MEM                      2u
#define MB_STG_LOGIC                    3u
#define MB_STG_IMG                      4u
#define MB_STG_NONE                     7u  // parent field only

// Record and result status
#define MB_ST_NOT_RUN                   0u
#define MB_ST_PASS                      1u
#define MB_ST_FAIL                      2u
#define MB_ST_DEGRADED                  3u
#define MB_ST_SKIPPED                   4u
#define MB_ST_ABORTED                   5u

// Fault codes
#define MB_CODE_NONE                    0x00u
#define MB_CODE_ACCESS                  0x01u
#define MB_CODE_BUSY                    0x02u
#define MB_CODE_WDOG                    0x03u
#define MB_CODE_DISABLED                0x04u
#define MB_CODE_PARENT                  0x05u
#define MB_CODE_ABORT_KEY               0x06u
#define MB_CODE_ABORT_SUPPLY            0x07u
#define MB_CODE_ABORT_RESET             0x08u
#define MB_CODE_ENG_HUNG                0x09u
#define MB_CODE_SUP_LOW                 0x10u
#define MB_CODE_SUP_HIGH                0x11u
#define MB_CODE_SUP_ADC_TO              0x12u
#define MB_CODE_SUP_CFG                 0x13u
#define MB_CODE_CLK_BAND                0x20u
#define MB_CODE_CLK_LOSS                0x21u
#define MB_CODE_CLK_READY_TO            0x22u
#define MB_CODE_CLK_LOCK_TO             0x23u
#define MB_CODE_CLK_DRIFT               0x24u
#define MB_CODE_CLK_CFG                 0x25u
#define MB_CODE_MEM_FAIL                0x30u
#define MB_CODE_MEM_BUDGET              0x31u
#define MB_CODE_MEM_CFG                 0x32u
#define MB_CODE_MEM_REPAIRED            0x33u  // PASS, item is the count of repaired memories
#define MB_CODE_MEM_UNREP               0x34u
#define MB_CODE_MEM_SPARE               0x35u
#define MB_CODE_MEM_CHAIN               0x36u
#define MB_CODE_LB_MISR                 0x40u
#define MB_CODE_LB_TIMEOUT              0x41u
#define MB_CODE_LB_ISO_TO               0x42u
#define MB_CODE_LB_CFG_DOM              0x43u
#define MB_CODE_LB_CFG_DIAG             0x44u
#define MB_CODE_LB_CFG_OWNER            0x45u
#define MB_CODE_LB_CFG                  0x46u
#define MB_CODE_LB_CFG_SEED             0x47u
#define MB_CODE_SELFCHK                 0x48u
#define MB_CODE_IMG_CRC                 0x50u
#define MB_CODE_IMG_BUS                 0x51u
#define MB_CODE_IMG_CFG                 0x52u
#define MB_CODE_RTS_PERIOD              0x60u

// Item for a global configuration error
#define MB_ITEM_GLOBAL                  0xFFu

// Item of a refused self-check
#define MB_ITEM_SELFCHK                 0x0Fu

// Fault sources
#define MB_NUM_SRC                      16u
#define MB_SRC_ACCESS                   0u
#define MB_SRC_BUSY                     1u
#define MB_SRC_WDOG                     2u
#define MB_SRC_SUP                      3u
#define MB_SRC_SUP_CFG                  4u
#define MB_SRC_CLK                      5u
#define MB_SRC_CLK_DRIFT                6u
#define MB_SRC_CLK_CFG                  7u
#define MB_SRC_MEM                      8u
#define MB_SRC_MEM_CFG                  9u
#define MB_SRC_LOGIC                    10u
#define MB_SRC_LOGIC_CFG                11u
#define MB_SRC_SELFCHK                  12u
#define MB_SRC_IMG                      13u
#define MB_SRC_IMG_CFG                  14u
#define MB_SRC_RTS_PERIOD               15u

// Fatal sources, fixed in hardware
#define MB_SRC_FATAL                    0x352Cu

// Keys and run targets
#define MB_KEY_START                    0xAu
#define MB_TGT_POST                     0x0u
#define MB_TGT_LBIST                    0x1u
#define MB_TGT_MBIST                    0x2u
#define MB_TGT_IMG                      0x3u
#define MB_TGT_SCHED                    0x4u
#define MB_TGT_REPLOAD                  0x5u

// Ports of keyed requests, STATUS.SW_PORT
#define MB_PORT_APB                     0u
#define MB_PORT_JTAG                    1u

// Starter of a power-on test, RUN.PORT and PREV_RUN.PORT
#define MB_RUN_PORT_STRAP               0u
#define MB_RUN_PORT_APB                 1u
#define MB_RUN_PORT_JTAG                2u

// Engines of the run arbiter
#define MB_NUM_ENG                      5u
#define MB_ENG_SUP                      0u
#define MB_ENG_CLK                      1u
#define MB_ENG_MBIST                    2u
#define MB_ENG_LBIST                    3u
#define MB_ENG_CRC                      4u

// Engine owners
#define MB_OWN_NONE                     0u
#define MB_OWN_POST                     1u
#define MB_OWN_SW                       2u
#define MB_OWN_SLICE                    3u

// Engine mode word
#define MB_MODE_OWNER_SHIFT             0u
#define MB_MODE_OWNER_MASK              0x00000003u
#define MB_MODE_LB_RUN_SHIFT            2u
#define MB_MODE_LB_RUN_MASK             0x0000000Cu
#define MB_MODE_LB_DIAG_SHIFT           4u
#define MB_MODE_LB_DIAG_MASK            0x00000010u
#define MB_MODE_LB_FAULT_INS_SHIFT      5u
#define MB_MODE_LB_FAULT_INS_MASK       0x00000020u
#define MB_MODE_LB_SELFCHK_SHIFT        6u
#define MB_MODE_LB_SELFCHK_MASK         0x00000040u
#define MB_MODE_MB_TRANSPARENT_SHIFT    2u
#define MB_MODE_MB_TRANSPARENT_MASK     0x00000004u
#define MB_MODE_MB_REPLOAD_SHIFT        3u
#define MB_MODE_MB_REPLOAD_MASK         0x00000008u

// LBIST run modes
#define MB_LB_RUN_RESTART               0u
#define MB_LB_RUN_CONTINUE              1u
#define MB_LB_RUN_PRELOAD               2u

// Engine result word {status, unit, code, item}
#define MB_RESULT_WIDTH                 23u
#define MB_RESULT_STATUS_SHIFT          20u
#define MB_RESULT_STATUS_MASK           0x00700000u
#define MB_RESULT_UNIT_SHIFT            16u
#define MB_RESULT_UNIT_MASK             0x000F0000u
#define MB_RESULT_CODE_SHIFT            8u
#define MB_RESULT_CODE_MASK             0x0000FF00u
#define MB_RESULT_ITEM_SHIFT            0u
#define MB_RESULT_ITEM_MASK             0x000000FFu

// Result bank record, not the same order as the result word
#define MB_RECORD_STATUS_SHIFT          0u
#define MB_RECORD_STATUS_MASK           0x00000007u
#define MB_RECORD_UNIT_SHIFT            4u
#define MB_RECORD_UNIT_MASK             0x000000F0u
#define MB_RECORD_CODE_SHIFT            8u
#define MB_RECORD_CODE_MASK             0x0000FF00u
#define MB_RECORD_ITEM_SHIFT            16u
#define MB_RECORD_ITEM_MASK             0x00FF0000u

// REGISTER WINDOWS

// Window numbers (PADDR[15:12])
#define MB_NUM_WIN                      11u
#define MB_WIN_REG                      0u
#define MB_WIN_SEQ                      1u
#define MB_WIN_FLT                      2u
#define MB_WIN_SUP                      3u
#define MB_WIN_CLK                      4u
#define MB_WIN_MBIST                    5u
#define MB_WIN_LBIST                    6u
#define MB_WIN_PM                       7u
#define MB_WIN_CRC                      8u
#define MB_WIN_RTS                      9u
#define MB_WIN_REP                      10u

// Window bases
#define MB_WIN_SIZE                     0x1000u
#define MB_WIN_BASE(w)                  (MB_WIN_SIZE * (w))
#define MB_REG_BASE                     0x0000u
#define MB_SEQ_BASE                     0x1000u
#define MB_FLT_BASE                     0x2000u
#define MB_SUP_BASE                     0x3000u
#define MB_CLK_BASE                     0x4000u
#define MB_MBIST_BASE                   0x5000u
#define MB_LBIST_BASE                   0x6000u
#define MB_PM_BASE                      0x7000u
#define MB_CRC_BASE                     0x8000u
#define MB_RTS_BASE                     0x9000u  // large build only
#define MB_REP_BASE                     0xA000u

// WINDOW 0, MB_REG

// ID
#define MB_REG_ID_OFFSET                0x000u
#define MB_REG_ID_MAGIC_SHIFT           16u
#define MB_REG_ID_MAGIC_MASK            0xFFFF0000u
#define MB_REG_ID_REV_SHIFT             8u
#define MB_REG_ID_REV_MASK              0x0000FF00u
#define MB_REG_ID_BUILD_SHIFT           0u
#define MB_REG_ID_BUILD_MASK            0x000000FFu
#define MB_REG_ID_MAGIC_VALUE           0x4D42u
#define MB_REG_ID_REV_VALUE             0x01u
#define MB_REG_ID_RESET_LARGE           0x4D420100u
#define MB_REG_ID_RESET_SMALL           0x4D420101u

// RUN_CTRL
#define MB_REG_RUN_CTRL_OFFSET          0x004u
#define MB_REG_RUN_CTRL_KEY_SHIFT       0u
#define MB_REG_RUN_CTRL_KEY_MASK        0x0000000Fu
#define MB_REG_RUN_CTRL_TARGET_SHIFT    4u
#define MB_REG_RUN_CTRL_TARGET_MASK     0x000000F0u
#define MB_REG_RUN_CTRL_MODE_SHIFT      8u
#define MB_REG_RUN_CTRL_MODE_MASK       0x00003F00u
#define MB_REG_RUN_CTRL_RESET           0x00000000u

// MODE holds bits [7:2] of the engine mode word, because mb_seq adds the
// owner bits. Shift a mode word right by this amount before placing it.
#define MB_REG_RUN_CTRL_MODE_WORD_LSB   2u

// SELFCHK
#define MB_REG_SELFCHK_OFFSET           0x008u
#define MB_REG_SELFCHK_KEY_SHIFT        0u
#define MB_REG_SELFCHK_KEY_MASK         0x0000000Fu
#define MB_REG_SELFCHK_FAULT_INS_SHIFT  4u
#define MB_REG_SELFCHK_FAULT_INS_MASK   0x00000010u
#define MB_REG_SELFCHK_RESET            0x00000000u

// STATUS, events (W1C)
#define MB_REG_STATUS_OFFSET            0x00Cu
#define MB_REG_STATUS_POST_DONE_SHIFT   0u
#define MB_REG_STATUS_POST_DONE_MASK    0x00000001u
#define MB_REG_STATUS_POST_FAIL_SHIFT   1u
#define MB_REG_STATUS_POST_FAIL_MASK    0x00000002u
#define MB_REG_STATUS_SW_DONE_SHIFT     2u
#define MB_REG_STATUS_SW_DONE_MASK      0x00000004u
#define MB_REG_STATUS_SW_FAIL_SHIFT     3u
#define MB_REG_STATUS_SW_FAIL_MASK      0x00000008u
#define MB_REG_STATUS_CHK_DONE_SHIFT    4u
#define MB_REG_STATUS_CHK_DONE_MASK     0x00000010u
#define MB_REG_STATUS_CHK_FAIL_SHIFT    5u
#define MB_REG_STATUS_CHK_FAIL_MASK     0x00000020u
#define MB_REG_STATUS_BUSY_REFUSED_SHIFT 6u
#define MB_REG_STATUS_BUSY_REFUSED_MASK 0x00000040u
#define MB_REG_STATUS_ACCESS_ERR_SHIFT  7u
#define MB_REG_STATUS_ACCESS_ERR_MASK   0x00000080u
#define MB_REG_STATUS_EVENTS_MASK       0x000000FFu

// STATUS, levels (RO)
#define MB_REG_STATUS_POST_BUSY_SHIFT   16u
#define MB_REG_STATUS_POST_BUSY_MASK    0x00010000u
#define MB_REG_STATUS_SW_BUSY_SHIFT     17u
#define MB_REG_STATUS_SW_BUSY_MASK      0x00020000u
#define MB_REG_STATUS_SCHED_ON_SHIFT    18u
#define MB_REG_STATUS_SCHED_ON_MASK     0x00040000u
#define MB_REG_STATUS_CLK_DEGRADED_SHIFT 19u
#define MB_REG_STATUS_CLK_DEGRADED_MASK 0x00080000u
#define MB_REG_STATUS_SW_PORT_SHIFT     20u
#define MB_REG_STATUS_SW_PORT_MASK      0x00100000u
#define MB_REG_STATUS_LEVELS_MASK       0x001F0000u

// IRQ_EN, one bit per STATUS event
#define MB_REG_IRQ_EN_OFFSET            0x010u
#define MB_REG_IRQ_EN_EN_SHIFT          0u
#define MB_REG_IRQ_EN_EN_MASK           0x000000FFu
#define MB_REG_IRQ_EN_RESET             0x00000000u

// RUN
#define MB_REG_RUN_OFFSET               0x100u
#define MB_REG_RUN_NUMBER_SHIFT         0u
#define MB_REG_RUN_NUMBER_MASK          0x0000FFFFu
#define MB_REG_RUN_ACTIVE_SHIFT         16u
#define MB_REG_RUN_ACTIVE_MASK          0x00010000u
#define MB_REG_RUN_CUR_STAGE_SHIFT      20u
#define MB_REG_RUN_CUR_STAGE_MASK       0x00700000u
#define MB_REG_RUN_PORT_SHIFT           24u
#define MB_REG_RUN_PORT_MASK            0x03000000u

// BANK_CLR
#define MB_REG_BANK_CLR_OFFSET          0x104u
#define MB_REG_BANK_CLR_KEY_SHIFT       0u
#define MB_REG_BANK_CLR_KEY_MASK        0x0000000Fu

// FIRST
#define MB_REG_FIRST_OFFSET             0x108u
#define MB_REG_FIRST_STAGE_SHIFT        0u
#define MB_REG_FIRST_STAGE_MASK         0x00000007u
#define MB_REG_FIRST_UNIT_SHIFT         4u
#define MB_REG_FIRST_UNIT_MASK          0x000000F0u
#define MB_REG_FIRST_CODE_SHIFT         8u
#define MB_REG_FIRST_CODE_MASK          0x0000FF00u
#define MB_REG_FIRST_ITEM_SHIFT         16u
#define MB_REG_FIRST_ITEM_MASK          0x00FF0000u
#define MB_REG_FIRST_VALID_SHIFT        31u
#define MB_REG_FIRST_VALID_MASK         0x80000000u

// ABORT
#define MB_REG_ABORT_OFFSET             0x10Cu
#define MB_REG_ABORT_RUN_SHIFT          0u
#define MB_REG_ABORT_RUN_MASK           0x0000FFFFu
#define MB_REG_ABORT_CODE_SHIFT         16u
#define MB_REG_ABORT_CODE_MASK          0x00FF0000u
#define MB_REG_ABORT_STAGE_SHIFT        24u
#define MB_REG_ABORT_STAGE_MASK         0x07000000u
#define MB_REG_ABORT_VALID_SHIFT        31u
#define MB_REG_ABORT_VALID_MASK         0x80000000u

// PEND, record layout below VALID
#define MB_REG_PEND_OFFSET              0x110u
#define MB_REG_PEND_RECORD_SHIFT        0u
#define MB_REG_PEND_RECORD_MASK         0x00FFFFFFu
#define MB_REG_PEND_VALID_SHIFT         31u
#define MB_REG_PEND_VALID_MASK          0x80000000u

// Stage records, s is MB_STG_*
#define MB_REG_STAGE_OFFSET(s)          (0x120u + 4u * (s))
#define MB_REG_PREV_RUN_OFFSET          0x140u
#define MB_REG_PREV_RUN_NUMBER_SHIFT    0u
#define MB_REG_PREV_RUN_NUMBER_MASK     0x0000FFFFu
#define MB_REG_PREV_RUN_PORT_SHIFT      24u
#define MB_REG_PREV_RUN_PORT_MASK       0x03000000u
#define MB_REG_PREV_STAGE_OFFSET(s)     (0x160u + 4u * (s))

// WINDOW 1, MB_SEQ

// STG_EN, bit s enables stage s
#define MB_SEQ_STG_EN_OFFSET            0x000u
#define MB_SEQ_STG_EN_EN_SHIFT          0u
#define MB_SEQ_STG_EN_EN_MASK           0x0000001Fu
#define MB_SEQ_STG_EN_RESET             0x0000001Fu

// STG_PARENT
#define MB_SEQ_STG_PARENT_OFFSET        0x004u
#define MB_SEQ_STG_PARENT_SUP_SHIFT     0u
#define MB_SEQ_STG_PARENT_SUP_MASK      0x00000007u
#define MB_SEQ_STG_PARENT_CLK_SHIFT     4u
#define MB_SEQ_STG_PARENT_CLK_MASK      0x00000070u
#define MB_SEQ_STG_PARENT_MEM_SHIFT     8u
#define MB_SEQ_STG_PARENT_MEM_MASK      0x00000700u
#define MB_SEQ_STG_PARENT_LOGIC_SHIFT   12u
#define MB_SEQ_STG_PARENT_LOGIC_MASK    0x00007000u
#define MB_SEQ_STG_PARENT_IMG_SHIFT     16u
#define MB_SEQ_STG_PARENT_IMG_MASK      0x00070000u
#define MB_SEQ_STG_PARENT_SHIFT(s)      (4u * (s))
#define MB_SEQ_STG_PARENT_RESET         0x00012107u

// Stage watchdogs, s is MB_STG_*
#define MB_SEQ_WDOG_OFFSET(s)           (0x010u + 4u * (s))
#define MB_SEQ_WDOG_LIMIT_SHIFT         0u
#define MB_SEQ_WDOG_LIMIT_MASK          0x00FFFFFFu
#define MB_SEQ_WDOG0_RESET              32768u
#define MB_SEQ_WDOG1_RESET              8192u     // clk_ref cycles
#define MB_SEQ_WDOG2_RESET              786432u
#define MB_SEQ_WDOG3_RESET              2097152u
#define MB_SEQ_WDOG4_RESET              1048576u

// STATUS
#define MB_SEQ_STATUS_OFFSET            0x030u
#define MB_SEQ_STATUS_ACTIVE_SHIFT      0u
#define MB_SEQ_STATUS_ACTIVE_MASK       0x00000001u
#define MB_SEQ_STATUS_DONE_SHIFT        1u
#define MB_SEQ_STATUS_DONE_MASK         0x00000002u
#define MB_SEQ_STATUS_PASS_SHIFT        2u
#define MB_SEQ_STATUS_PASS_MASK         0x00000004u
#define MB_SEQ_STATUS_DEGRADED_SHIFT    3u
#define MB_SEQ_STATUS_DEGRADED_MASK     0x00000008u
#define MB_SEQ_STATUS_SCHED_SHIFT       4u
#define MB_SEQ_STATUS_SCHED_MASK        0x00000010u
#define MB_SEQ_STATUS_HUNG_SHIFT        5u
#define MB_SEQ_STATUS_HUNG_MASK         0x000000E0u
#define MB_SEQ_STATUS_HUNG_BIT(e)       (1u << (3u + (e)))  // e is MB_ENG_MBIST, _LBIST or _CRC
#define MB_SEQ_STATUS_STAGE_SHIFT       8u
#define MB_SEQ_STATUS_STAGE_MASK        0x00000700u
#define MB_SEQ_STATUS_RECORDED_SHIFT    16u
#define MB_SEQ_STATUS_RECORDED_MASK     0x001F0000u

// STATUS.STAGE once every stage has recorded
#define MB_SEQ_STATUS_STAGE_ALL         5u

// OWNER, e is MB_ENG_*, value is MB_OWN_*
#define MB_SEQ_OWNER_OFFSET             0x034u
#define MB_SEQ_OWNER_ENG_SHIFT(e)       (2u * (e))
#define MB_SEQ_OWNER_ENG_MASK(e)        (0x3u << (2u * (e)))

// WINDOW 2, MB_FLT

// STATUS, CAUSE and IRQ_EN, bit s per MB_SRC_*
#define MB_FLT_STATUS_OFFSET            0x000u
#define MB_FLT_CAUSE_OFFSET             0x004u
#define MB_FLT_IRQ_EN_OFFSET            0x008u
#define MB_FLT_SRC_MASK                 0x0000FFFFu
#define MB_FLT_SRC_BIT(s)               (1u << (s))
#define MB_FLT_IRQ_EN_RESET             0x00000000u

// CTRL
#define MB_FLT_CTRL_OFFSET              0x00Cu
#define MB_FLT_CTRL_CNT_CLR_SHIFT       0u
#define MB_FLT_CTRL_CNT_CLR_MASK        0x00000001u

// MIN_ACT
#define MB_FLT_MIN_ACT_OFFSET           0x010u
#define MB_FLT_MIN_ACT_CYCLES_SHIFT     0u
#define MB_FLT_MIN_ACT_CYCLES_MASK      0x0000FFFFu
#define MB_FLT_MIN_ACT_RESET            0x00000400u

// ERR
#define MB_FLT_ERR_OFFSET               0x014u
#define MB_FLT_ERR_ERR_N_SHIFT          0u
#define MB_FLT_ERR_ERR_N_MASK           0x00000001u

// FIRST
#define MB_FLT_FIRST_OFFSET             0x020u
#define MB_FLT_FIRST_SOURCE_SHIFT       0u
#define MB_FLT_FIRST_SOURCE_MASK        0x0000000Fu
#define MB_FLT_FIRST_CODE_SHIFT         8u
#define MB_FLT_FIRST_CODE_MASK          0x0000FF00u
#define MB_FLT_FIRST_ITEM_SHIFT         16u
#define MB_FLT_FIRST_ITEM_MASK          0x00FF0000u
#define MB_FLT_FIRST_VALID_SHIFT        31u
#define MB_FLT_FIRST_VALID_MASK         0x80000000u

// FIRST_TIME
#define MB_FLT_FIRST_TIME_OFFSET        0x024u

// Event counts, four 8-bit counts per register
#define MB_FLT_COUNT_OFFSET(k)          (0x040u + 4u * (k))
#define MB_FLT_COUNT_SRC_OFFSET(s)      (0x040u + 4u * ((s) >> 2))
#define MB_FLT_COUNT_SRC_SHIFT(s)       (8u * ((s) & 3u))
#define MB_FLT_COUNT_SRC_MASK(s)        (0xFFu << (8u * ((s) & 3u)))
#define MB_FLT_COUNT_MAX                255u

// WINDOW 3, MB_SUP

// Rail limits
#define MB_SUP_ORDER_ENTRIES            8u
#define MB_SUP_DEV_MAX                  2047u

// SUP_CTRL
#define MB_SUP_CTRL_OFFSET              0x000u
#define MB_SUP_CTRL_MON_EN_SHIFT        0u
#define MB_SUP_CTRL_MON_EN_MASK         0x00000001u
#define MB_SUP_CTRL_RESET               0x00000001u

// SUP_ORDER, entry k is the rail checked in position k
#define MB_SUP_ORDER_OFFSET             0x004u
#define MB_SUP_ORDER_ENTRY_SHIFT(k)     (3u * (k))
#define MB_SUP_ORDER_ENTRY_MASK(k)      (0x7u << (3u * (k)))
#define MB_SUP_ORDER_COUNT_SHIFT        24u
#define MB_SUP_ORDER_COUNT_MASK         0x0F000000u
#define MB_SUP_ORDER_RESET_LARGE        0x08FAC688u
#define MB_SUP_ORDER_RESET_SMALL        0x04FAC688u

// SUP_TIMEOUT, clk cycles
#define MB_SUP_TIMEOUT_OFFSET           0x008u
#define MB_SUP_TIMEOUT_MASK             0x0000FFFFu
#define MB_SUP_TIMEOUT_RESET            256u

// SUP_STATUS, rail bit r in OUT, PASSED and MON
#define MB_SUP_STATUS_OFFSET            0x00Cu
#define MB_SUP_STATUS_BUSY_SHIFT        0u
#define MB_SUP_STATUS_BUSY_MASK         0x00000001u
#define MB_SUP_STATUS_MON_ACTIVE_SHIFT  1u
#define MB_SUP_STATUS_MON_ACTIVE_MASK   0x00000002u
#define MB_SUP_STATUS_OUT_SHIFT         8u
#define MB_SUP_STATUS_OUT_MASK          0x0000FF00u
#define MB_SUP_STATUS_PASSED_SHIFT      16u
#define MB_SUP_STATUS_PASSED_MASK       0x00FF0000u
#define MB_SUP_STATUS_MON_SHIFT         24u
#define MB_SUP_STATUS_MON_MASK          0xFF000000u

// SUP_RESULT
#define MB_SUP_RESULT_OFFSET            0x010u
#define MB_SUP_RESULT_STATUS_SHIFT      0u
#define MB_SUP_RESULT_STATUS_MASK       0x00000007u
#define MB_SUP_RESULT_CODE_SHIFT        8u
#define MB_SUP_RESULT_CODE_MASK         0x0000FF00u
#define MB_SUP_RESULT_ITEM_SHIFT        16u
#define MB_SUP_RESULT_ITEM_MASK         0x00FF0000u

// RAIL_NOM
#define MB_SUP_RAIL_NOM_OFFSET(r)       (0x100u + 0x10u * (r))
#define MB_SUP_RAIL_NOM_MASK            0x00000FFFu
#define MB_SUP_RAIL_NOM_RESET           0x00000800u

// RAIL_WIN, per-mil
#define MB_SUP_RAIL_WIN_OFFSET(r)       (0x104u + 0x10u * (r))
#define MB_SUP_RAIL_WIN_WINDOW_SHIFT    0u
#define MB_SUP_RAIL_WIN_WINDOW_MASK     0x000003FFu
#define MB_SUP_RAIL_WIN_HYST_SHIFT      16u
#define MB_SUP_RAIL_WIN_HYST_MASK       0x03FF0000u
#define MB_SUP_RAIL_WIN_HYST_RESET      5u

// Reset WINDOW by rail type
#define MB_SUP_WINDOW_CORE              30u
#define MB_SUP_WINDOW_IO                50u
#define MB_SUP_WINDOW_ANALOG            20u

// RAIL_PARENT
#define MB_SUP_RAIL_PARENT_OFFSET(r)    (0x108u + 0x10u * (r))
#define MB_SUP_RAIL_PARENT_PARENT_SHIFT 0u
#define MB_SUP_RAIL_PARENT_PARENT_MASK  0x00000007u
#define MB_SUP_RAIL_PARENT_NONE_SHIFT   3u
#define MB_SUP_RAIL_PARENT_NONE_MASK    0x00000008u
#define MB_SUP_RAIL_PARENT_RESET        0x00000008u

// RAIL_STAT, DEV is two's complement
#define MB_SUP_RAIL_STAT_OFFSET(r)      (0x200u + 0x4u * (r))
#define MB_SUP_RAIL_STAT_SUM_SHIFT      0u
#define MB_SUP_RAIL_STAT_SUM_MASK       0x00001FFFu
#define MB_SUP_RAIL_STAT_DEV_SHIFT      16u
#define MB_SUP_RAIL_STAT_DEV_MASK       0x0FFF0000u
#define MB_SUP_RAIL_STAT_VALID_SHIFT    28u
#define MB_SUP_RAIL_STAT_VALID_MASK     0x10000000u
#define MB_SUP_RAIL_STAT_OUT_SHIFT      29u
#define MB_SUP_RAIL_STAT_OUT_MASK       0x20000000u

// WINDOW 4, MB_CLK

// CTRL
#define MB_CLK_CTRL_OFFSET              0x000u
#define MB_CLK_CTRL_WINDOW_SHIFT        0u
#define MB_CLK_CTRL_WINDOW_MASK         0x00000FFFu
#define MB_CLK_CTRL_LOSS_SHIFT          16u
#define MB_CLK_CTRL_LOSS_MASK           0x003F0000u
#define MB_CLK_CTRL_SOURCE_SHIFT        24u
#define MB_CLK_CTRL_SOURCE_MASK         0x03000000u
#define MB_CLK_CTRL_HOLD_SHIFT          31u
#define MB_CLK_CTRL_HOLD_MASK           0x80000000u
#define MB_CLK_CTRL_RESET               0x00200080u

// CTRL limits
#define MB_CLK_WINDOW_MIN               16u
#define MB_CLK_WINDOW_MAX               4095u
#define MB_CLK_LOSS_MIN                 4u
#define MB_CLK_LOSS_MAX                 56u

// STATUS, clock bit k in PASSED, FAILED and DRIFT
#define MB_CLK_STATUS_OFFSET            0x004u
#define MB_CLK_STATUS_BUSY_SHIFT        0u
#define MB_CLK_STATUS_BUSY_MASK         0x00000001u
#define MB_CLK_STATUS_LOADING_SHIFT     1u
#define MB_CLK_STATUS_LOADING_MASK      0x00000002u
#define MB_CLK_STATUS_FALLBACK_SHIFT    2u
#define MB_CLK_STATUS_FALLBACK_MASK     0x00000004u
#define MB_CLK_STATUS_FATAL_SHIFT       3u
#define MB_CLK_STATUS_FATAL_MASK        0x00000008u
#define MB_CLK_STATUS_PASSED_SHIFT      8u
#define MB_CLK_STATUS_PASSED_MASK       0x00000F00u
#define MB_CLK_STATUS_FAILED_SHIFT      12u
#define MB_CLK_STATUS_FAILED_MASK       0x0000F000u
#define MB_CLK_STATUS_DRIFT_SHIFT       16u
#define MB_CLK_STATUS_DRIFT_MASK        0x000F0000u

// RESULT, engine result word
#define MB_CLK_RESULT_OFFSET            0x008u
#define MB_CLK_RESULT_MASK              0x007FFFFFu

// CFG
#define MB_CLK_CFG_OFFSET(k)            (0x020u + 0x20u * (k))
#define MB_CLK_CFG_EN_SHIFT             0u
#define MB_CLK_CFG_EN_MASK              0x00000001u
#define MB_CLK_CFG_PLL_SHIFT            1u
#define MB_CLK_CFG_PLL_MASK             0x00000002u
#define MB_CLK_CFG_PEN_SHIFT            2u
#define MB_CLK_CFG_PEN_MASK             0x00000004u
#define MB_CLK_CFG_PARENT_SHIFT         4u
#define MB_CLK_CFG_PARENT_MASK          0x00000030u

// EXPECT
#define MB_CLK_EXPECT_OFFSET(k)         (0x024u + 0x20u * (k))
#define MB_CLK_EXPECT_EXP_SHIFT         0u
#define MB_CLK_EXPECT_EXP_MASK          0x00007FFFu

// BAND
#define MB_CLK_BAND_OFFSET(k)           (0x028u + 0x20u * (k))
#define MB_CLK_BAND_FAIL_SHIFT          0u
#define MB_CLK_BAND_FAIL_MASK           0x00000FFFu
#define MB_CLK_BAND_DRIFT_SHIFT         16u
#define MB_CLK_BAND_DRIFT_MASK          0x0FFF0000u

// TIMEOUT, clk_ref cycles
#define MB_CLK_TIMEOUT_OFFSET(k)        (0x02Cu + 0x20u * (k))
#define MB_CLK_TIMEOUT_READY_SHIFT      0u
#define MB_CLK_TIMEOUT_READY_MASK       0x00000FFFu
#define MB_CLK_TIMEOUT_LOCK_SHIFT       16u
#define MB_CLK_TIMEOUT_LOCK_MASK        0x0FFF0000u

// STATE
#define MB_CLK_STATE_OFFSET(k)          (0x030u + 0x20u * (k))
#define MB_CLK_STATE_STATE_SHIFT        0u
#define MB_CLK_STATE_STATE_MASK         0x00000007u
#define MB_CLK_STATE_DRIFT_SHIFT        3u
#define MB_CLK_STATE_DRIFT_MASK         0x00000008u
#define MB_CLK_STATE_CODE_SHIFT         8u
#define MB_CLK_STATE_CODE_MASK          0x0000FF00u
#define MB_CLK_STATE_COUNT_SHIFT        16u
#define MB_CLK_STATE_COUNT_MASK         0xFFFF0000u

// Clock states
#define MB_CLK_ST_OFF                   0u
#define MB_CLK_ST_WAIT                  1u
#define MB_CLK_ST_CHECK                 2u
#define MB_CLK_ST_MON                   3u
#define MB_CLK_ST_FAIL                  4u
#define MB_CLK_ST_SKIP                  5u

// Clock 0 reset, 96 MHz system PLL
#define MB_CLK_CFG0_RESET               0x00000003u
#define MB_CLK_EXPECT0_RESET            768u
#define MB_CLK_BAND0_RESET              0x000F0026u
#define MB_CLK_TIMEOUT0_RESET           0x04000600u

// Clock 1 reset, 48 MHz from clock 0
#define MB_CLK_CFG1_RESET               0x00000005u
#define MB_CLK_EXPECT1_RESET            384u
#define MB_CLK_BAND1_RESET              0x00070013u
#define MB_CLK_TIMEOUT1_RESET           0x00000200u

// Clock 2 reset, 200 MHz PLL from clock 0
#define MB_CLK_CFG2_RESET               0x00000007u
#define MB_CLK_EXPECT2_RESET            1600u
#define MB_CLK_BAND2_RESET              0x00200050u
#define MB_CLK_TIMEOUT2_RESET           0x04000600u

// Clock 3 reset, 40 MHz crystal
#define MB_CLK_CFG3_RESET               0x00000001u
#define MB_CLK_EXPECT3_RESET            320u
#define MB_CLK_BAND3_RESET              0x00060010u
#define MB_CLK_TIMEOUT3_RESET           0x00000800u

// WINDOW 5, MB_MBIST

// CTRL
#define MB_MBIST_CTRL_OFFSET            0x000u
#define MB_MBIST_CTRL_UCODE_SEL_SHIFT   0u
#define MB_MBIST_CTRL_UCODE_SEL_MASK    0x00000001u
#define MB_MBIST_CTRL_ROW_FAST_SHIFT    1u
#define MB_MBIST_CTRL_ROW_FAST_MASK     0x00000002u
#define MB_MBIST_CTRL_BG_SHIFT          2u
#define MB_MBIST_CTRL_BG_MASK           0x0000000Cu
#define MB_MBIST_CTRL_UCODE_LEN_SHIFT   4u
#define MB_MBIST_CTRL_UCODE_LEN_MASK    0x00000070u
#define MB_MBIST_CTRL_RESET             0x00000050u

// Backgrounds
#define MB_MBIST_BG_SOLID               0u
#define MB_MBIST_BG_CHECKER             1u
#define MB_MBIST_BG_ROW_STRIPE          2u
#define MB_MBIST_BG_COLUMN_STRIPE       3u

// STATUS
#define MB_MBIST_STATUS_OFFSET          0x004u
#define MB_MBIST_STATUS_BUSY_SHIFT      0u
#define MB_MBIST_STATUS_BUSY_MASK       0x00000001u
#define MB_MBIST_STATUS_LOG_FULL_SHIFT  1u
#define MB_MBIST_STATUS_LOG_FULL_MASK   0x00000002u

// RESULT, engine result word
#define MB_MBIST_RESULT_OFFSET          0x008u
#define MB_MBIST_RESULT_MASK            0x007FFFFFu

// FAIL_MAP, memory bit m in each half. After a repair flow the low half
// holds the memories left unrepairable or with a defective spare.
#define MB_MBIST_FAIL_MAP_OFFSET        0x00Cu
#define MB_MBIST_FAIL_MAP_MISCOMPARE_SHIFT 0u
#define MB_MBIST_FAIL_MAP_MISCOMPARE_MASK 0x0000FFFFu
#define MB_MBIST_FAIL_MAP_SKIPPED_SHIFT 16u
#define MB_MBIST_FAIL_MAP_SKIPPED_MASK  0xFFFF0000u

// MEM_EN, memory bit m
#define MB_MBIST_MEM_EN_OFFSET          0x010u
#define MB_MBIST_MEM_EN_RESET_LARGE     0x0000FFFFu
#define MB_MBIST_MEM_EN_RESET_SMALL     0x0000000Fu

// BUDGET
#define MB_MBIST_BUDGET_OFFSET          0x014u
#define MB_MBIST_BUDGET_MASK            0x000000FFu
#define MB_MBIST_BUDGET_RESET           4u

// WEIGHT0 and WEIGHT1, 4 bits per memory
#define MB_MBIST_WEIGHT0_OFFSET         0x018u
#define MB_MBIST_WEIGHT1_OFFSET         0x01Cu
#define MB_MBIST_WEIGHT_OFFSET(m)       (0x018u + 4u * ((m) >> 3))
#define MB_MBIST_WEIGHT_SHIFT(m)        (4u * ((m) & 7u))
#define MB_MBIST_WEIGHT_MASK(m)         (0xFu << (4u * ((m) & 7u)))
// Reset value of the large build. The small build resets WEIGHT0 to
// 0x00001111 (bits [31:16] read as zero), and WEIGHT1 reads as zero.
#define MB_MBIST_WEIGHT_RESET           0x11111111u

// PAUSE, cycles
#define MB_MBIST_PAUSE_OFFSET           0x020u
#define MB_MBIST_PAUSE_MASK             0x00FFFFFFu
#define MB_MBIST_PAUSE_RESET            0x00000400u

// Software transparent run
#define MB_MBIST_TR_MEM_OFFSET          0x024u
#define MB_MBIST_TR_MEM_MASK            0x0000000Fu
#define MB_MBIST_TR_ADDR_OFFSET         0x028u
#define MB_MBIST_TR_ADDR_MASK           0x00000FFFu
#define MB_MBIST_TR_WORDS_OFFSET        0x02Cu
#define MB_MBIST_TR_WORDS_MASK          0x00001FFFu
#define MB_MBIST_TR_WORDS_RESET         0x00001000u
#define MB_MBIST_TR_NEXT_OFFSET         0x030u
#define MB_MBIST_TR_NEXT_MASK           0x00000FFFu

// UCODE0 to UCODE7
#define MB_MBIST_UCODE_COUNT            8u
#define MB_MBIST_UCODE_OFFSET(e)        (0x040u + 4u * (e))
#define MB_MBIST_UCODE_OPS_SHIFT        0u
#define MB_MBIST_UCODE_OPS_MASK         0x00000FFFu
#define MB_MBIST_UCODE_OP_SHIFT(k)      (2u * (k))
#define MB_MBIST_UCODE_OP_INVERSE(k)    (0x1u << (2u * (k)))
#define MB_MBIST_UCODE_OP_WRITE(k)      (0x2u << (2u * (k)))
#define MB_MBIST_UCODE_NUM_OPS_SHIFT    12u
#define MB_MBIST_UCODE_NUM_OPS_MASK     0x00007000u
#define MB_MBIST_UCODE_DIR_SHIFT        16u
#define MB_MBIST_UCODE_DIR_MASK         0x00030000u

// Element directions
#define MB_MBIST_DIR_UP                 0u
#define MB_MBIST_DIR_DOWN               1u
#define MB_MBIST_DIR_EITHER             2u
#define MB_MBIST_DIR_PAUSE              3u

// March C- reset program
#define MB_MBIST_UCODE0_RESET           0x00021002u
#define MB_MBIST_UCODE1_RESET           0x0000200Cu
#define MB_MBIST_UCODE2_RESET           0x00002009u
#define MB_MBIST_UCODE3_RESET           0x0001200Cu
#define MB_MBIST_UCODE4_RESET           0x00012009u
#define MB_MBIST_UCODE5_RESET           0x00021000u
#define MB_MBIST_UCODE6_RESET           0x00000000u
#define MB_MBIST_UCODE7_RESET           0x00000000u

// LOG_STAT
#define MB_MBIST_LOG_STAT_OFFSET        0x080u
#define MB_MBIST_LOG_STAT_COUNT_SHIFT   0u
#define MB_MBIST_LOG_STAT_COUNT_MASK    0x0000001Fu
#define MB_MBIST_LOG_STAT_CLR_SHIFT     8u
#define MB_MBIST_LOG_STAT_CLR_MASK      0x00000100u
#define MB_MBIST_LOG_STAT_OVERFLOW_SHIFT 16u
#define MB_MBIST_LOG_STAT_OVERFLOW_MASK 0xFFFF0000u

// Failure log entries
#define MB_MBIST_LOG_ENTRIES            16u
#define MB_MBIST_LOG_INFO_OFFSET(i)     (0x100u + 0x10u * (i))
#define MB_MBIST_LOG_BITS0_OFFSET(i)    (0x104u + 0x10u * (i))
#define MB_MBIST_LOG_BITS1_OFFSET(i)    (0x108u + 0x10u * (i))
#define MB_MBIST_LOG_BITS2_OFFSET(i)    (0x10Cu + 0x10u * (i))
#define MB_MBIST_LOG_BITS2_MASK         0x000000FFu

// LOG_INFO
#define MB_MBIST_LOG_INFO_ADDR_SHIFT    0u
#define MB_MBIST_LOG_INFO_ADDR_MASK     0x00000FFFu
#define MB_MBIST_LOG_INFO_OPERATION_SHIFT 20u
#define MB_MBIST_LOG_INFO_OPERATION_MASK 0x00700000u
#define MB_MBIST_LOG_INFO_ELEMENT_SHIFT 24u
#define MB_MBIST_LOG_INFO_ELEMENT_MASK  0x07000000u
#define MB_MBIST_LOG_INFO_MEM_SHIFT     28u
#define MB_MBIST_LOG_INFO_MEM_MASK      0xF0000000u

// WINDOW 6, MB_LBIST

// STATUS
#define MB_LBIST_STATUS_OFFSET          0x000u
#define MB_LBIST_STATUS_DONE_SHIFT      0u
#define MB_LBIST_STATUS_DONE_MASK       0x00000001u
#define MB_LBIST_STATUS_FAIL_SHIFT      1u
#define MB_LBIST_STATUS_FAIL_MASK       0x00000002u
#define MB_LBIST_STATUS_TIMEOUT_SHIFT   2u
#define MB_LBIST_STATUS_TIMEOUT_MASK    0x00000004u
#define MB_LBIST_STATUS_BUSY_SHIFT      3u
#define MB_LBIST_STATUS_BUSY_MASK       0x00000008u
#define MB_LBIST_STATUS_FAIL_SEG_SHIFT  4u
#define MB_LBIST_STATUS_FAIL_SEG_MASK   0x00000030u
#define MB_LBIST_STATUS_FAIL_DOM_SHIFT  6u
#define MB_LBIST_STATUS_FAIL_DOM_MASK   0x000000C0u
#define MB_LBIST_STATUS_CODE_SHIFT      8u
#define MB_LBIST_STATUS_CODE_MASK       0x0000FF00u
#define MB_LBIST_STATUS_ITEM_SHIFT      16u
#define MB_LBIST_STATUS_ITEM_MASK       0x00FF0000u
#define MB_LBIST_STATUS_W1C_MASK        0x000000F7u

// SEG_MASK, segment bit s in each field
#define MB_LBIST_SEG_MASK_OFFSET        0x004u
#define MB_LBIST_SEG_MASK_POST_SHIFT    0u
#define MB_LBIST_SEG_MASK_POST_MASK     0x0000000Fu
#define MB_LBIST_SEG_MASK_SERVICE_SHIFT 4u
#define MB_LBIST_SEG_MASK_SERVICE_MASK  0x000000F0u
#define MB_LBIST_SEG_MASK_SW_SHIFT      8u
#define MB_LBIST_SEG_MASK_SW_MASK       0x00000F00u
#define MB_LBIST_SEG_MASK_RESET         0x000003C3u

// RUN_CFG
#define MB_LBIST_RUN_CFG_OFFSET         0x008u
#define MB_LBIST_RUN_CFG_DOMAINS_SHIFT  0u
#define MB_LBIST_RUN_CFG_DOMAINS_MASK   0x0000000Fu
#define MB_LBIST_RUN_CFG_INTERVALS_SHIFT 4u
#define MB_LBIST_RUN_CFG_INTERVALS_MASK 0x00000FF0u
#define MB_LBIST_RUN_CFG_PRELOAD_SHIFT  12u
#define MB_LBIST_RUN_CFG_PRELOAD_MASK   0x00003000u
#define MB_LBIST_RUN_CFG_RESET          0x00000001u

// TIMEOUT, cycles, 0 disables
#define MB_LBIST_TIMEOUT_OFFSET         0x00Cu
#define MB_LBIST_TIMEOUT_RESET          0x001C0000u

// ISO_TIMEOUT, cycles
#define MB_LBIST_ISO_TIMEOUT_OFFSET     0x010u
#define MB_LBIST_ISO_TIMEOUT_MASK       0x0000FFFFu
#define MB_LBIST_ISO_TIMEOUT_RESET      0x00000100u

// DOM_RST, reset length minus one
#define MB_LBIST_DOM_RST_OFFSET         0x014u
#define MB_LBIST_DOM_RST_MASK           0x0000001Fu
#define MB_LBIST_DOM_RST_RESET          15u

// RESULT, engine result word
#define MB_LBIST_RESULT_OFFSET          0x018u
#define MB_LBIST_RESULT_MASK            0x007FFFFFu

// CHAIN_LEN, chain length minus one
#define MB_LBIST_CHAIN_LEN_OFFSET(d)    (0x020u + 4u * (d))
#define MB_LBIST_CHAIN_LEN_MASK         0x000000FFu
#define MB_LBIST_CHAIN_LEN_RESET        199u

// SEG_DESC
#define MB_LBIST_SEGMENTS               4u
#define MB_LBIST_SEG_DESC_OFFSET(s)     (0x030u + 4u * (s))
#define MB_LBIST_SEG_DESC_START_SHIFT   0u
#define MB_LBIST_SEG_DESC_START_MASK    0x0000003Fu
#define MB_LBIST_SEG_DESC_COUNT_SHIFT   8u
#define MB_LBIST_SEG_DESC_COUNT_MASK    0x00007F00u
#define MB_LBIST_SEG_DESC_RESET(s)      ((8u * (s)) | (8u << 8))

// LANE, resume point
#define MB_LBIST_LANE_OFFSET(d)         (0x040u + 4u * (d))
#define MB_LBIST_LANE_SEGMENT_SHIFT     0u
#define MB_LBIST_LANE_SEGMENT_MASK      0x00000003u
#define MB_LBIST_LANE_INTERVAL_SHIFT    2u
#define MB_LBIST_LANE_INTERVAL_MASK     0x000000FCu
#define MB_LBIST_LANE_OWNER_SHIFT       8u
#define MB_LBIST_LANE_OWNER_MASK        0x00000300u

// RECORD, interval records of the control memory
#define MB_LBIST_RECORDS                64u
#define MB_LBIST_RECORD_OFFSET(r)       (0x100u + 4u * (r))
#define MB_LBIST_RECORD_PATTERNS_SHIFT  0u
#define MB_LBIST_RECORD_PATTERNS_MASK   0x0000FFFFu
#define MB_LBIST_RECORD_PRE_SHIFT       16u
#define MB_LBIST_RECORD_PRE_MASK        0x00070000u
#define MB_LBIST_RECORD_POST_SHIFT      19u
#define MB_LBIST_RECORD_POST_MASK       0x00380000u
#define MB_LBIST_RECORD_XSEL_SHIFT      22u
#define MB_LBIST_RECORD_XSEL_MASK       0x00C00000u
#define MB_LBIST_RECORD_LOC_SHIFT       24u
#define MB_LBIST_RECORD_LOC_MASK        0x01000000u
#define MB_LBIST_RECORD_LP_SHIFT        25u
#define MB_LBIST_RECORD_LP_MASK         0x02000000u

// Reset records of segments 0 to 3
#define MB_LBIST_RECORD_RESET_SEG0      0x00120100u
#define MB_LBIST_RECORD_RESET_SEG1      0x01120100u
#define MB_LBIST_RECORD_RESET_SEG2      0x02120020u
#define MB_LBIST_RECORD_RESET_SEG3      0x03120020u

// WINDOW 7, MB_PM

// Table index e is 4 * segment + domain, XMASK index is 4 * domain + select.
// 64-bit entries take two words, low word first.
#define MB_PM_ENTRIES                   16u
#define MB_PM_SEED_OFFSET(e)            (0x000u + 4u * (e))
#define MB_PM_GOLDEN_LO_OFFSET(e)       (0x080u + 8u * (e))
#define MB_PM_GOLDEN_HI_OFFSET(e)       (0x084u + 8u * (e))
#define MB_PM_XMASK_LO_OFFSET(i)        (0x100u + 8u * (i))
#define MB_PM_XMASK_HI_OFFSET(i)        (0x104u + 8u * (i))
#define MB_PM_SIG_LO_OFFSET(d)          (0x180u + 8u * (d))
#define MB_PM_SIG_HI_OFFSET(d)          (0x184u + 8u * (d))
#define MB_PM_INDEX(segment, domain)    (4u * (segment) + (domain))
#define MB_PM_XMASK_INDEX(domain, select) (4u * (domain) + (select))

// WINDOW 8, MB_CRC

// Image
#define MB_CRC_IMG_BASE_OFFSET          0x000u
#define MB_CRC_IMG_LEN_OFFSET           0x004u
#define MB_CRC_IMG_BASE_RESET           0x00000000u
#define MB_CRC_IMG_LEN_RESET            0x00000000u

// IMG_RETRY
#define MB_CRC_IMG_RETRY_OFFSET         0x008u
#define MB_CRC_IMG_RETRY_MASK           0x0000000Fu
#define MB_CRC_IMG_RETRY_RESET          2u

// IMG_STATUS
#define MB_CRC_IMG_STATUS_OFFSET        0x00Cu
#define MB_CRC_IMG_STATUS_BUSY_SHIFT    0u
#define MB_CRC_IMG_STATUS_BUSY_MASK     0x00000001u
#define MB_CRC_IMG_STATUS_DONE_SHIFT    1u
#define MB_CRC_IMG_STATUS_DONE_MASK     0x00000002u
#define MB_CRC_IMG_STATUS_STATUS_SHIFT  2u
#define MB_CRC_IMG_STATUS_STATUS_MASK   0x0000001Cu
#define MB_CRC_IMG_STATUS_CODE_SHIFT    8u
#define MB_CRC_IMG_STATUS_CODE_MASK     0x0000FF00u
#define MB_CRC_IMG_STATUS_RETRIES_SHIFT 16u
#define MB_CRC_IMG_STATUS_RETRIES_MASK  0x000F0000u

// Check values
#define MB_CRC_IMG_CRC_OFFSET           0x010u
#define MB_CRC_IMG_TRAILER_OFFSET       0x014u
#define MB_CRC_IMG_ERR_ADDR_OFFSET      0x018u

// WINDOW 9, MB_RTS

// Items, domain d is item d and memory m is item 16 + m
#define MB_RTS_ITEMS                    32u
#define MB_RTS_ITEM_DOM(d)              (d)
#define MB_RTS_ITEM_MEM(m)              (16u + (m))

// Engines of a slice
#define MB_RTS_ENG_LBIST                0u
#define MB_RTS_ENG_MBIST                1u

// STATUS
#define MB_RTS_STATUS_OFFSET            0x000u
#define MB_RTS_STATUS_EN_SHIFT          0u
#define MB_RTS_STATUS_EN_MASK           0x00000001u
#define MB_RTS_STATUS_WIN_SHIFT         1u
#define MB_RTS_STATUS_WIN_MASK          0x00000002u
#define MB_RTS_STATUS_REQ_SHIFT         2u
#define MB_RTS_STATUS_REQ_MASK          0x00000004u
#define MB_RTS_STATUS_BUSY_SHIFT        3u
#define MB_RTS_STATUS_BUSY_MASK         0x00000008u
#define MB_RTS_STATUS_ITEM_SHIFT        8u
#define MB_RTS_STATUS_ITEM_MASK         0x00001F00u

// ITEM_EN, also the layout of COVERED and LATE
#define MB_RTS_ITEM_EN_OFFSET           0x004u
#define MB_RTS_ITEM_EN_DOM_SHIFT        0u
#define MB_RTS_ITEM_EN_DOM_MASK         0x0000000Fu
#define MB_RTS_ITEM_EN_MEM_SHIFT        16u
#define MB_RTS_ITEM_EN_MEM_MASK         0xFFFF0000u
#define MB_RTS_ITEM_EN_RESET            0xFFFF000Fu

// MEM_WORDS, 0 is stored as 1
#define MB_RTS_MEM_WORDS_OFFSET         0x008u
#define MB_RTS_MEM_WORDS_WORDS_SHIFT    0u
#define MB_RTS_MEM_WORDS_WORDS_MASK     0x00000FFFu
#define MB_RTS_MEM_WORDS_RESET          256u

// PRESCALE, one tick every CYCLES + 1 cycles
#define MB_RTS_PRESCALE_OFFSET          0x00Cu
#define MB_RTS_PRESCALE_CYCLES_SHIFT    0u
#define MB_RTS_PRESCALE_CYCLES_MASK     0x00FFFFFFu
#define MB_RTS_PRESCALE_RESET           95999u

// PERIOD, ticks, 0 turns the check off
#define MB_RTS_PERIOD_OFFSET            0x010u
#define MB_RTS_PERIOD_TICKS_SHIFT       0u
#define MB_RTS_PERIOD_TICKS_MASK        0x0000FFFFu
#define MB_RTS_PERIOD_RESET             1000u

// LAST
#define MB_RTS_LAST_OFFSET              0x014u
#define MB_RTS_LAST_RESULT_SHIFT        0u
#define MB_RTS_LAST_RESULT_MASK         0x007FFFFFu
#define MB_RTS_LAST_ITEM_SHIFT          24u
#define MB_RTS_LAST_ITEM_MASK           0x1F000000u
#define MB_RTS_LAST_VALID_SHIFT         31u
#define MB_RTS_LAST_VALID_MASK          0x80000000u

// Counters, wrapping
#define MB_RTS_SLICES_OFFSET            0x018u
#define MB_RTS_PREEMPTS_OFFSET          0x01Cu

// Coverage, item layout as ITEM_EN
#define MB_RTS_COVERED_OFFSET           0x020u
#define MB_RTS_LATE_OFFSET              0x024u

// DOM_STATE0 to DOM_STATE3
#define MB_RTS_DOM_STATE_OFFSET(d)      (0x040u + 4u * (d))
#define MB_RTS_DOM_STATE_SEG_SHIFT      0u
#define MB_RTS_DOM_STATE_SEG_MASK       0x00000003u
#define MB_RTS_DOM_STATE_DONE_SHIFT     4u
#define MB_RTS_DOM_STATE_DONE_MASK      0x000000F0u
#define MB_RTS_DOM_STATE_LANE_SHIFT     16u
#define MB_RTS_DOM_STATE_LANE_MASK      0x03FF0000u

// MEM_STATE0 to MEM_STATE15
#define MB_RTS_MEM_STATE_OFFSET(m)      (0x080u + 4u * (m))
#define MB_RTS_MEM_STATE_ADDR_SHIFT     0u
#define MB_RTS_MEM_STATE_ADDR_MASK      0x00000FFFu
#define MB_RTS_MEM_STATE_DONE_SHIFT     16u
#define MB_RTS_MEM_STATE_DONE_MASK      0x0FFF0000u

// AGE0 to AGE31, ticks
#define MB_RTS_AGE_OFFSET(i)            (0x100u + 4u * (i))
#define MB_RTS_AGE_TICKS_SHIFT          0u
#define MB_RTS_AGE_TICKS_MASK           0x0000FFFFu

// WINDOW 10, MB_MBIST_REP

// Repair states of the solution file
#define MB_REP_NONE                     0u
#define MB_REP_REPAIRED                 1u
#define MB_REP_UNREP                    2u
#define MB_REP_SPARE                    3u

// CTRL
#define MB_REP_CTRL_OFFSET              0x000u
#define MB_REP_CTRL_EN_SHIFT            0u
#define MB_REP_CTRL_EN_MASK             0x00000001u
#define MB_REP_CTRL_IRQ_EN_SHIFT        1u
#define MB_REP_CTRL_IRQ_EN_MASK         0x00000002u
#define MB_REP_CTRL_RESET               0x00000001u

// STATUS, W1C but BUSY
#define MB_REP_STATUS_OFFSET            0x004u
#define MB_REP_STATUS_REPAIRED_SHIFT    0u
#define MB_REP_STATUS_REPAIRED_MASK     0x00000001u
#define MB_REP_STATUS_CHAIN_FAULT_SHIFT 1u
#define MB_REP_STATUS_CHAIN_FAULT_MASK  0x00000002u
#define MB_REP_STATUS_WR_REFUSED_SHIFT  2u
#define MB_REP_STATUS_WR_REFUSED_MASK   0x00000004u
#define MB_REP_STATUS_BUSY_SHIFT        8u
#define MB_REP_STATUS_BUSY_MASK         0x00000100u
#define MB_REP_STATUS_W1C_MASK          0x00000007u

// STATE, two bits per memory, kept through a warm reset
#define MB_REP_STATE_OFFSET             0x008u
#define MB_REP_STATE_SHIFT(m)           (2u * (m))
#define MB_REP_STATE_MASK(m)            (0x3u << (2u * (m)))

// ROWS0 to ROWS15, kept through a warm reset
#define MB_REP_ROWS_OFFSET(m)           (0x100u + 8u * (m))
#define MB_REP_ROWS_ROW0_SHIFT          0u
#define MB_REP_ROWS_ROW0_MASK           0x00000FFFu
#define MB_REP_ROWS_ROW0_EN_SHIFT       12u
#define MB_REP_ROWS_ROW0_EN_MASK        0x00001000u
#define MB_REP_ROWS_ROW1_SHIFT          16u
#define MB_REP_ROWS_ROW1_MASK           0x0FFF0000u
#define MB_REP_ROWS_ROW1_EN_SHIFT       28u
#define MB_REP_ROWS_ROW1_EN_MASK        0x10000000u

// COLS0 to COLS15, kept through a warm reset
#define MB_REP_COLS_OFFSET(m)           (0x104u + 8u * (m))
#define MB_REP_COLS_BIT0_SHIFT          0u
#define MB_REP_COLS_BIT0_MASK           0x0000007Fu
#define MB_REP_COLS_COL0_EN_SHIFT       7u
#define MB_REP_COLS_COL0_EN_MASK        0x00000080u
#define MB_REP_COLS_BIT1_SHIFT          8u
#define MB_REP_COLS_BIT1_MASK           0x00007F00u
#define MB_REP_COLS_COL1_EN_SHIFT       15u
#define MB_REP_COLS_COL1_EN_MASK        0x00008000u

// JTAG ACCESS

// Instruction register, 5 bits
#define MB_JTAG_IR_WIDTH                5u
#define MB_JTAG_IR_CAPTURE              0x01u
#define MB_JTAG_INS_IDCODE              0x01u
#define MB_JTAG_INS_ACCESS              0x11u
#define MB_JTAG_INS_BYPASS              0x1Fu
#define MB_JTAG_IDCODE_RESET            0x14D42001u

// ACCESS data register, 49 bits
#define MB_JTAG_ACCESS_WIDTH            49u
#define MB_JTAG_ACCESS_OP_SHIFT         0u
#define MB_JTAG_ACCESS_OP_MASK          0x0000000000003ull
#define MB_JTAG_ACCESS_STATUS_SHIFT     0u
#define MB_JTAG_ACCESS_STATUS_MASK      0x0000000000003ull
#define MB_JTAG_ACCESS_ADDR_SHIFT       2u
#define MB_JTAG_ACCESS_ADDR_MASK        0x000000000FFFCull
#define MB_JTAG_ACCESS_DATA_SHIFT       16u
#define MB_JTAG_ACCESS_DATA_MASK        0x0FFFFFFFF0000ull
#define MB_JTAG_ACCESS_CLEAR_SHIFT      48u
#define MB_JTAG_ACCESS_CLEAR_MASK       0x1000000000000ull

// OP, shifted in
#define MB_JTAG_OP_NOP                  0u
#define MB_JTAG_OP_READ                 1u
#define MB_JTAG_OP_WRITE                2u

// STATUS, captured
#define MB_JTAG_STATUS_OK               0u
#define MB_JTAG_STATUS_FAILED           2u
#define MB_JTAG_STATUS_BUSY             3u

// ADDR is the word address, the APB byte address bits [15:2]
#define MB_JTAG_ACCESS_ADDR(byte_addr)  ((unsigned long long)((byte_addr) >> 2) << MB_JTAG_ACCESS_ADDR_SHIFT)

#endif
