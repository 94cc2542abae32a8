[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . --top mb_fv_bira mb_mbist_bira.v mb_fv_bira.sv
prep -top mb_fv_bira

[files]
rtl/include/mb_defs.vh
rtl/include/mb_widths.vh
rtl/units/mb_mbist_bira.v
formal/mb_fv_bira.sv
