# The sequencer before and after its port widths came from the width
# macros and the stage function of mb_seq_post became mb_seq_stage.
[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/units/mb_seq_arb.v gold/rtl/units/mb_seq_post.v gold/rtl/units/mb_seq.v
prep -top mb_seq
flatten

[gate]
read_verilog -sv -Irtl/include rtl/units/mb_seq_arb.v rtl/units/mb_seq_stage.v rtl/units/mb_seq_post.v rtl/units/mb_seq.v
prep -top mb_seq
flatten

# These nets of mb_seq_post are aliases or shared terms of other matched
# nets in one version only, so they are left out as cut points.
[match mb_seq]
gold-nomatch post_abort
gate-nomatch post_abort
gold-nomatch u_post.post_abort_o
gate-nomatch u_post.post_abort_o
gold-nomatch u_arb.post_abort_i
gate-nomatch u_arb.post_abort_i
gold-nomatch u_post.img_eng_res
gate-nomatch u_post.img_eng_res
gold-nomatch u_post.img_start
gate-nomatch u_post.img_start
gold-nomatch u_post.img_hung_rec
gate-nomatch u_post.img_hung_rec
gold-nomatch u_post.img_wdog
gate-nomatch u_post.img_wdog
gold-nomatch u_post.img_cap
gate-nomatch u_post.img_cap
gold-nomatch u_post.img_cap_res
gate-nomatch u_post.img_cap_res

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
