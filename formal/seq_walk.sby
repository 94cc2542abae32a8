[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 40

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . --top mb_fv_seq_walk mb_sync2.v mb_rst_sync.v mb_rst_ctrl.v mb_seq_arb.v mb_seq_stage.v mb_seq_post.v mb_seq.v mb_fv_seq_walk.sv
prep -top mb_fv_seq_walk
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
rtl/units/mb_seq_stage.v
rtl/units/mb_seq_post.v
rtl/units/mb_seq.v
formal/mb_fv_seq_walk.sv
