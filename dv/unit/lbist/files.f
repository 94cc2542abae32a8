+incdir+rtl/include
rtl/units/mb_sync2.v
rtl/units/mb_ram_rf.v
rtl/units/mb_pm_lane.v
rtl/units/mb_pm.v
rtl/units/mb_lbist_iso.v
rtl/units/mb_lbist_regs.v
rtl/units/mb_lbist_cfg.v
rtl/units/mb_lbist_scan.v
rtl/units/mb_lbist_ctrl.v
rtl/units/mb_lbist.v
dv/cut/mb_cut_cg.v
dv/cut/mb_cut_mac_crc.v
dv/cut/mb_cut_domain.v
dv/checkers/mb_lbist_chk.sv
dv/unit/lbist/tb_lbist.sv
