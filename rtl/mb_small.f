+incdir+rtl/include
rtl/units/mb_sync2.v
rtl/units/mb_rst_sync.v
rtl/units/mb_ram_rf.v
rtl/units/mb_rst_ctrl.v
rtl/units/mb_reg_bank.v
rtl/units/mb_tap_bridge.v
rtl/units/mb_reg.v
rtl/units/mb_tap.v
rtl/units/mb_flt.v
rtl/units/mb_seq_arb.v
rtl/units/mb_seq_stage.v
rtl/units/mb_seq_post.v
rtl/units/mb_seq.v
rtl/units/mb_crc.v
rtl/units/mb_sup_sort16.v
rtl/units/mb_sup_div.v
rtl/units/mb_sup_regs.v
rtl/units/mb_sup.v
rtl/units/mb_clk_xing.v
rtl/units/mb_clk_cnt.v
rtl/units/mb_clk_mon.v
rtl/units/mb_clk_core.v
rtl/units/mb_clk_regs.v
rtl/units/mb_clk.v
rtl/units/mb_col.v
rtl/units/mb_col_log.v
rtl/units/mb_mbist_pwr.v
rtl/units/mb_mbist_lane.v
rtl/units/mb_mbist_regs.v
rtl/units/mb_mbist_bira.v
rtl/units/mb_mbist_dispatch.v
rtl/units/mb_mbist_flow.v
rtl/units/mb_mbist_rep_load.v
rtl/units/mb_mbist_rep.v
rtl/units/mb_mbist.v
rtl/units/mb_pm_lane.v
rtl/units/mb_pm.v
rtl/units/mb_lbist_iso.v
rtl/units/mb_lbist_regs.v
rtl/units/mb_lbist_cfg.v
rtl/units/mb_lbist_scan.v
rtl/units/mb_lbist_ctrl.v
rtl/units/mb_lbist.v
rtl/units/mb_rts_count.v
rtl/units/mb_rts.v
rtl/mb_top.v
