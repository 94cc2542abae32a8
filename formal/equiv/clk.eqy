# The clock monitor before and after its port widths came from the width macros.
[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/units/mb_sync2.v gold/rtl/units/mb_rst_sync.v gold/rtl/units/mb_clk_xing.v gold/rtl/units/mb_clk_cnt.v gold/rtl/units/mb_clk_mon.v gold/rtl/units/mb_clk_core.v gold/rtl/units/mb_clk_regs.v gold/rtl/units/mb_clk.v
prep -top mb_clk
flatten

[gate]
read_verilog -sv -Irtl/include rtl/units/mb_sync2.v rtl/units/mb_rst_sync.v rtl/units/mb_clk_xing.v rtl/units/mb_clk_cnt.v rtl/units/mb_clk_mon.v rtl/units/mb_clk_core.v rtl/units/mb_clk_regs.v rtl/units/mb_clk.v
prep -top mb_clk
flatten

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
