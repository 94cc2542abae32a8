# The register block before and after its port widths came from the width macros.
[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/units/mb_reg_bank.v gold/rtl/units/mb_reg.v
prep -top mb_reg
flatten

[gate]
read_verilog -sv -Irtl/include rtl/units/mb_reg_bank.v rtl/units/mb_reg.v
prep -top mb_reg
flatten

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
