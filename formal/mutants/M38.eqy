# The padding above the 42 bits of a repair word is never selected, because
# the bit counter never leaves 0 to 41. Run from the repository root.
[gold]
read_verilog -sv -Irtl/include rtl/units/mb_mbist_rep_load.v
chparam -set NMEM 2 mb_mbist_rep_load
prep -top mb_mbist_rep_load

[gate]
read_verilog -sv -Irtl/include build/eqy/M38_mb_mbist_rep_load.v
chparam -set NMEM 2 mb_mbist_rep_load
prep -top mb_mbist_rep_load

[match mb_mbist_rep_load]
gold-nomatch fet_word_pad
gate-nomatch fet_word_pad

[strategy sby]
use sby
depth 24
engine smtbmc yices
