[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . --top mb_fv_flt mb_sync2.v mb_rst_sync.v mb_rst_ctrl.v mb_flt.v mb_fv_flt.sv
prep -top mb_fv_flt

[files]
rtl/include/mb_widths.vh
rtl/include/mb_defs.vh
rtl/units/mb_sync2.v
rtl/units/mb_rst_sync.v
rtl/units/mb_rst_ctrl.v
rtl/units/mb_flt.v
formal/mb_fv_flt.sv
