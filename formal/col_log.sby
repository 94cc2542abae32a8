[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . --top mb_fv_col_log mb_ram_rf.v mb_col_log.v mb_fv_col_log.sv
prep -top mb_fv_col_log

[files]
rtl/include/mb_widths.vh
rtl/include/mb_defs.vh
rtl/units/mb_ram_rf.v
rtl/units/mb_col_log.v
formal/mb_fv_col_log.sv
