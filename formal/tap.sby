[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . --top mb_fv_tap mb_sync2.v mb_rst_sync.v mb_tap.v mb_tap_bridge.v mb_fv_tap.sv
prep -top mb_fv_tap

[files]
rtl/include/mb_widths.vh
rtl/include/mb_defs.vh
rtl/include/mb_jtag.vh
rtl/units/mb_sync2.v
rtl/units/mb_rst_sync.v
rtl/units/mb_tap.v
rtl/units/mb_tap_bridge.v
formal/mb_fv_tap.sv
