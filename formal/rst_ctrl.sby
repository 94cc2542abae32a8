[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . --top mb_fv_rst_ctrl mb_sync2.v mb_rst_sync.v mb_rst_ctrl.v mb_fv_rst_ctrl.sv
prep -top mb_fv_rst_ctrl

[files]
rtl/include/mb_widths.vh
rtl/include/mb_defs.vh
rtl/units/mb_sync2.v
rtl/units/mb_rst_sync.v
rtl/units/mb_rst_ctrl.v
formal/mb_fv_rst_ctrl.sv
