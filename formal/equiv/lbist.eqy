# The logic self-test engine before and after its port widths came from the width macros.
[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/units/mb_sync2.v gold/rtl/units/mb_ram_rf.v gold/rtl/units/mb_lbist_iso.v gold/rtl/units/mb_lbist_regs.v gold/rtl/units/mb_lbist_cfg.v gold/rtl/units/mb_lbist_scan.v gold/rtl/units/mb_lbist_ctrl.v gold/rtl/units/mb_pm_lane.v gold/rtl/units/mb_pm.v gold/rtl/units/mb_lbist.v
prep -top mb_lbist
flatten

[gate]
read_verilog -sv -Irtl/include rtl/units/mb_sync2.v rtl/units/mb_ram_rf.v rtl/units/mb_lbist_iso.v rtl/units/mb_lbist_regs.v rtl/units/mb_lbist_cfg.v rtl/units/mb_lbist_scan.v rtl/units/mb_lbist_ctrl.v rtl/units/mb_pm_lane.v rtl/units/mb_pm.v rtl/units/mb_lbist.v
prep -top mb_lbist
flatten

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
