# The image reader before and after its port widths came from the width macros.
[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/units/mb_crc.v
prep -top mb_crc
flatten

[gate]
read_verilog -sv -Irtl/include rtl/units/mb_crc.v
prep -top mb_crc
flatten

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
