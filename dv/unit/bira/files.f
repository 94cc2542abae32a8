+incdir+rtl/include
rtl/units/mb_mbist_bira.v
dv/checkers/mb_mbist_bira_chk.sv
dv/unit/bira/tb_bira.sv
