[tasks]
owner
release

[options]
mode prove

[engines]
abc pdr

[script]
owner: read_slang -D FORMAL -I . --top mb_fv_seq_arb mb_sync2.v mb_rst_sync.v mb_rst_ctrl.v mb_seq_arb.v mb_fv_seq_arb.sv
release: read_slang -D FORMAL -D FV_NO_ANSWER -I . --top mb_fv_seq_arb mb_sync2.v mb_rst_sync.v mb_rst_ctrl.v mb_seq_arb.v mb_fv_seq_arb.sv
prep -top mb_fv_seq_arb
flatten
techmap t:$shiftx
setundef -anyseq
opt -fast

[files]
rtl/include/mb_widths.vh
rtl/include/mb_defs.vh
rtl/units/mb_sync2.v
rtl/units/mb_rst_sync.v
rtl/units/mb_rst_ctrl.v
rtl/units/mb_seq_arb.v
formal/mb_fv_seq_arb.sv
