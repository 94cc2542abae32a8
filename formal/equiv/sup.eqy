# The supply digest before and after its port widths came from the width macros.
[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/units/mb_sup_sort16.v gold/rtl/units/mb_sup_div.v gold/rtl/units/mb_sup_regs.v gold/rtl/units/mb_sup.v
prep -top mb_sup
flatten

[gate]
read_verilog -sv -Irtl/include rtl/units/mb_sup_sort16.v rtl/units/mb_sup_div.v rtl/units/mb_sup_regs.v rtl/units/mb_sup.v
prep -top mb_sup
flatten

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
