# The fault collector before and after its port widths came from the width macros.
[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/units/mb_flt.v
prep -top mb_flt
flatten

[gate]
read_verilog -sv -Irtl/include rtl/units/mb_flt.v
prep -top mb_flt
flatten

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
