+incdir+rtl/include
rtl/units/mb_sync2.v
rtl/units/mb_rst_sync.v
rtl/units/mb_tap.v
dv/checkers/mb_tap_chk.sv
dv/unit/tap/tb_tap.sv
