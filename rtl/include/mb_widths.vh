// Widths of the shared records, for use in port lists.
`ifndef MB_WIDTHS_VH
`define MB_WIDTHS_VH

`define MB_RES_W 23  // result {status, unit, code, item}
`define MB_ST_W 3
`define MB_UNIT_W 4
`define MB_CODE_W 8
`define MB_ITEM_W 8
`define MB_STG_W 3
`define MB_OWN_W 2
`define MB_MODE_W 8
`define MB_TGT_W 4
`define MB_REP_WORD_W 42

// COUNTS
`define MB_NUM_STAGES 5
`define MB_NUM_ENG 5
`define MB_NUM_SRC 16

`endif
