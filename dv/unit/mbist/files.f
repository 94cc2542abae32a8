+incdir+rtl/include
rtl/units/mb_ram_rf.v
rtl/units/mb_col.v
rtl/units/mb_col_log.v
rtl/units/mb_mbist_pwr.v
rtl/units/mb_mbist_lane.v
rtl/units/mb_mbist_regs.v
rtl/units/mb_mbist_bira.v
rtl/units/mb_mbist_dispatch.v
rtl/units/mb_mbist_rep_load.v
rtl/units/mb_mbist_rep.v
rtl/units/mb_mbist_flow.v
rtl/units/mb_mbist.v
dv/checkers/mb_col_chk.sv
dv/checkers/mb_mbist_chk.sv
dv/checkers/mb_mbist_bira_chk.sv
dv/checkers/mb_mbist_rep_chk.sv
dv/unit/mbist/mbist_tb_pkg.sv
dv/unit/mbist/mbist_sram.sv
dv/unit/mbist/tb_mbist.sv
