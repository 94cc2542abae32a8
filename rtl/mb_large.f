+incdir+rtl/include
rtl/units/mb_sync2.v
rtl/units/mb_rst_sync.v
rtl/units/mb_ram_rf.v
rtl/units/mb_rst_ctrl.v
rtl/units/mb_reg_bank.v
rtl/units/mb_reg.v
rtl/units/mb_flt.v
rtl/units/mb_seq_arb.v
rtl/units/mb_seq_post.v
rtl/units/mb_seq.v
rtl/mb_top.v
