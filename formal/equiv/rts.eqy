# The scheduler before and after its port widths came from the width
# macros and its two split counts moved into mb_rts_count.
[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/units/mb_ram_rf.v gold/rtl/units/mb_rts.v
prep -top mb_rts
flatten

[gate]
read_verilog -sv -Irtl/include rtl/units/mb_ram_rf.v rtl/units/mb_rts_count.v rtl/units/mb_rts.v
prep -top mb_rts
flatten

[match mb_rts]
gold-match rts_slices_q u_slice_count.count_q
gold-match rts_preempts_q u_preempt_count.count_q
gold-match rts_slices_wrap_q u_slice_count.wrap_q
gold-match rts_preempts_wrap_q u_preempt_count.wrap_q

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
