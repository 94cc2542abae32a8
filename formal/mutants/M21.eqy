# The line of M21 exists only where NCHAIN is at most 32, so both sides
# are built with the small build's sizes. Run from the repository root.
[gold]
read_verilog -sv -Irtl/include rtl/units/mb_ram_rf.v rtl/units/mb_pm_lane.v rtl/units/mb_pm.v
chparam -set NCHAIN 16 -set NDOM 1 mb_pm
prep -top mb_pm

[gate]
read_verilog -sv -Irtl/include rtl/units/mb_ram_rf.v rtl/units/mb_pm_lane.v build/eqy/M21_mb_pm.v
chparam -set NCHAIN 16 -set NDOM 1 mb_pm
prep -top mb_pm

[match mb_pm]
gold-nomatch pm_mask_hi_rdata
gate-nomatch pm_mask_hi_rdata

[strategy sby]
use sby
depth 10
engine smtbmc yices
