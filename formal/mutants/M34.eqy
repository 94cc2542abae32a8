# The default of cur_row_slot is overwritten before every use, so the
# analyzer is compared at a small size. Run from the repository root.
[gold]
read_verilog -sv -Irtl/include rtl/units/mb_mbist_bira.v
chparam -set AW 4 -set CW 1 -set DW 4 mb_mbist_bira
prep -top mb_mbist_bira

[gate]
read_verilog -sv -Irtl/include build/eqy/M34_mb_mbist_bira.v
chparam -set AW 4 -set CW 1 -set DW 4 mb_mbist_bira
prep -top mb_mbist_bira

[strategy sby]
use sby
depth 10
engine smtbmc yices
