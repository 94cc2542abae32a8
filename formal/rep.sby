[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . --top mb_fv_rep mb_mbist_rep_load.v mb_mbist_rep.v mb_fv_rep.sv
prep -top mb_fv_rep

[files]
rtl/include/mb_defs.vh
rtl/include/mb_widths.vh
rtl/units/mb_mbist_rep_load.v
rtl/units/mb_mbist_rep.v
formal/mb_fv_rep.sv
