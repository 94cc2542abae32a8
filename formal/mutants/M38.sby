[tasks]
large
small

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
large: read_slang -D FORMAL -I . --top mb_fv_m38 -G NMEM=16 mb_mbist_rep_load.v mb_mbist_rep_load_mutant.v mb_fv_m38.sv
small: read_slang -D FORMAL -I . --top mb_fv_m38 -G NMEM=4 mb_mbist_rep_load.v mb_mbist_rep_load_mutant.v mb_fv_m38.sv
prep -top mb_fv_m38

[files]
rtl/include/mb_widths.vh
rtl/units/mb_mbist_rep_load.v
mb_mbist_rep_load_mutant.v $MUTANT_DIR/mb_mbist_rep_load.v
formal/mutants/mb_fv_m38.sv
