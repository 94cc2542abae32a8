// Shared codes, fault sources and register windows of Macon-BIST.

`include "mb_widths.vh"

// UNIT CODES
localparam [3:0] MB_UNIT_NONE  = 4'd0;
localparam [3:0] MB_UNIT_REG   = 4'd1;
localparam [3:0] MB_UNIT_SEQ   = 4'd2;
localparam [3:0] MB_UNIT_FLT   = 4'd3;
localparam [3:0] MB_UNIT_SUP   = 4'd4;
localparam [3:0] MB_UNIT_CLK   = 4'd5;
localparam [3:0] MB_UNIT_MBIST = 4'd6;
localparam [3:0] MB_UNIT_LBIST = 4'd7;
localparam [3:0] MB_UNIT_CRC   = 4'd8;
localparam [3:0] MB_UNIT_RTS   = 4'd9;

// STAGES
localparam integer MB_NUM_STAGES = `MB_NUM_STAGES;
localparam [2:0] MB_STG_SUP   = 3'd0;
localparam [2:0] MB_STG_CLK   = 3'd1;
localparam [2:0] MB_STG_MEM   = 3'd2;
localparam [2:0] MB_STG_LOGIC = 3'd3;
localparam [2:0] MB_STG_IMG   = 3'd4;
localparam [2:0] MB_STG_NONE  = 3'd7;  // parent field: no parent

// RECORD AND RESULT STATUS
localparam [2:0] MB_ST_NOT_RUN  = 3'd0;
localparam [2:0] MB_ST_PASS     = 3'd1;
localparam [2:0] MB_ST_FAIL     = 3'd2;
localparam [2:0] MB_ST_DEGRADED = 3'd3;
localparam [2:0] MB_ST_SKIPPED  = 3'd4;
localparam [2:0] MB_ST_ABORTED  = 3'd5;

// RESULT WORD {status, unit, code, item}
localparam integer MB_RES_W   = `MB_RES_W;
localparam integer MB_RES_ST  = 20;  // status at [22:20]
localparam integer MB_RES_UN  = 16;  // unit at [19:16]
localparam integer MB_RES_CD  = 8;   // code at [15:8]
localparam integer MB_RES_IT  = 0;   // item at [7:0]

// FAULT CODES
localparam [7:0] MB_CODE_NONE         = 8'h00;
localparam [7:0] MB_CODE_ACCESS       = 8'h01;
localparam [7:0] MB_CODE_BUSY         = 8'h02;
localparam [7:0] MB_CODE_WDOG         = 8'h03;
localparam [7:0] MB_CODE_DISABLED     = 8'h04;
localparam [7:0] MB_CODE_PARENT       = 8'h05;
localparam [7:0] MB_CODE_ABORT_KEY    = 8'h06;
localparam [7:0] MB_CODE_ABORT_SUPPLY = 8'h07;
localparam [7:0] MB_CODE_ABORT_RESET  = 8'h08;
localparam [7:0] MB_CODE_ENG_HUNG     = 8'h09;  // item is the engine
localparam [7:0] MB_CODE_SUP_LOW      = 8'h10;
localparam [7:0] MB_CODE_SUP_HIGH     = 8'h11;
localparam [7:0] MB_CODE_SUP_ADC_TO   = 8'h12;
localparam [7:0] MB_CODE_SUP_CFG      = 8'h13;
localparam [7:0] MB_CODE_CLK_BAND     = 8'h20;
localparam [7:0] MB_CODE_CLK_LOSS     = 8'h21;
localparam [7:0] MB_CODE_CLK_READY_TO = 8'h22;
localparam [7:0] MB_CODE_CLK_LOCK_TO  = 8'h23;
localparam [7:0] MB_CODE_CLK_DRIFT    = 8'h24;
localparam [7:0] MB_CODE_CLK_CFG      = 8'h25;
localparam [7:0] MB_CODE_MEM_FAIL     = 8'h30;
localparam [7:0] MB_CODE_MEM_BUDGET   = 8'h31;
localparam [7:0] MB_CODE_MEM_CFG      = 8'h32;
localparam [7:0] MB_CODE_MEM_REPAIRED = 8'h33;  // PASS, item is the count of repaired memories
localparam [7:0] MB_CODE_MEM_UNREP    = 8'h34;
localparam [7:0] MB_CODE_MEM_SPARE    = 8'h35;
localparam [7:0] MB_CODE_MEM_CHAIN    = 8'h36;
localparam [7:0] MB_CODE_LB_MISR      = 8'h40;
localparam [7:0] MB_CODE_LB_TIMEOUT   = 8'h41;
localparam [7:0] MB_CODE_LB_ISO_TO    = 8'h42;
localparam [7:0] MB_CODE_LB_CFG_DOM   = 8'h43;
localparam [7:0] MB_CODE_LB_CFG_DIAG  = 8'h44;
localparam [7:0] MB_CODE_LB_CFG_OWNER = 8'h45;
localparam [7:0] MB_CODE_LB_CFG       = 8'h46;
localparam [7:0] MB_CODE_LB_CFG_SEED  = 8'h47;  // item is the domain
localparam [7:0] MB_CODE_SELFCHK      = 8'h48;
localparam [7:0] MB_CODE_IMG_CRC      = 8'h50;
localparam [7:0] MB_CODE_IMG_BUS      = 8'h51;
localparam [7:0] MB_CODE_IMG_CFG      = 8'h52;
localparam [7:0] MB_CODE_RTS_PERIOD   = 8'h60;

// FAULT SOURCES
localparam integer MB_NUM_SRC        = `MB_NUM_SRC;
localparam integer MB_SRC_ACCESS     = 0;
localparam integer MB_SRC_BUSY       = 1;
localparam integer MB_SRC_WDOG       = 2;
localparam integer MB_SRC_SUP        = 3;
localparam integer MB_SRC_SUP_CFG    = 4;
localparam integer MB_SRC_CLK        = 5;
localparam integer MB_SRC_CLK_DRIFT  = 6;
localparam integer MB_SRC_CLK_CFG    = 7;
localparam integer MB_SRC_MEM        = 8;
localparam integer MB_SRC_MEM_CFG    = 9;
localparam integer MB_SRC_LOGIC      = 10;
localparam integer MB_SRC_LOGIC_CFG  = 11;
localparam integer MB_SRC_SELFCHK    = 12;
localparam integer MB_SRC_IMG        = 13;
localparam integer MB_SRC_IMG_CFG    = 14;
localparam integer MB_SRC_RTS_PERIOD = 15;

// Fixed on purpose: software cannot make a fatal source non-fatal.
localparam [MB_NUM_SRC-1:0] MB_SRC_FATAL = 16'b0011_0101_0010_1100;

// KEYS AND RUN TARGETS
localparam [3:0] MB_KEY_START   = 4'hA;
localparam [3:0] MB_TGT_POST    = 4'd0;
localparam [3:0] MB_TGT_LBIST   = 4'd1;
localparam [3:0] MB_TGT_MBIST   = 4'd2;
localparam [3:0] MB_TGT_IMG     = 4'd3;
localparam [3:0] MB_TGT_SCHED   = 4'd4;
localparam [3:0] MB_TGT_REPLOAD = 4'd5;

// ENGINE MODE WORD
localparam integer MB_MODE_W     = `MB_MODE_W;
localparam [1:0] MB_OWN_NONE    = 2'd0;
localparam [1:0] MB_OWN_POST    = 2'd1;
localparam [1:0] MB_OWN_SW      = 2'd2;
localparam [1:0] MB_OWN_SLICE   = 2'd3;

// ENGINES OF THE RUN ARBITER
localparam integer MB_NUM_ENG   = `MB_NUM_ENG;
localparam integer MB_ENG_SUP   = 0;
localparam integer MB_ENG_CLK   = 1;
localparam integer MB_ENG_MBIST = 2;
localparam integer MB_ENG_LBIST = 3;
localparam integer MB_ENG_CRC   = 4;

// REGISTER WINDOWS (PADDR[15:12])
localparam integer MB_NUM_WIN   = 11;
localparam integer MB_WIN_REG   = 0;
localparam integer MB_WIN_SEQ   = 1;
localparam integer MB_WIN_FLT   = 2;
localparam integer MB_WIN_SUP   = 3;
localparam integer MB_WIN_CLK   = 4;
localparam integer MB_WIN_MBIST = 5;
localparam integer MB_WIN_LBIST = 6;
localparam integer MB_WIN_PM    = 7;
localparam integer MB_WIN_CRC   = 8;
localparam integer MB_WIN_RTS   = 9;
localparam integer MB_WIN_REP   = 10;

// MEMORY REPAIR
// Repair word of one macro: {col1 en, bit1, col0 en, bit0, row1 en, row1, row0 en, row0}
localparam integer MB_REP_ROW_W  = 12;
localparam integer MB_REP_BIT_W  = 7;
localparam integer MB_REP_WORD_W = 2 * (MB_REP_ROW_W + 1) + 2 * (MB_REP_BIT_W + 1);
localparam integer MB_REP_ROW0   = 0;   // row 0 at [11:0], enable at [12]
localparam integer MB_REP_ROW1   = 13;  // row 1 at [24:13], enable at [25]
localparam integer MB_REP_COL0   = 26;  // bit 0 at [32:26], enable at [33]
localparam integer MB_REP_COL1   = 34;  // bit 1 at [40:34], enable at [41]
localparam [1:0] MB_REP_NONE     = 2'd0;
localparam [1:0] MB_REP_REPAIRED = 2'd1;
localparam [1:0] MB_REP_UNREP    = 2'd2;
localparam [1:0] MB_REP_SPARE    = 2'd3;
