[tasks]
pads

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . --top mb_fv_m43 mb_sync2.v mb_rst_sync.v mb_tap.v mb_sync2_mutant.v mb_rst_sync_mutant.v mb_tap_mutant.v mb_fv_m43.sv
prep -top mb_fv_m43

[files]
rtl/include/mb_jtag.vh
rtl/units/mb_sync2.v
rtl/units/mb_rst_sync.v
rtl/units/mb_tap.v
mb_sync2_mutant.v $MUTANT_DIR/mb_sync2.v
mb_rst_sync_mutant.v $MUTANT_DIR/mb_rst_sync.v
mb_tap_mutant.v $MUTANT_DIR/mb_tap.v
formal/mutants/mb_fv_m43.sv
