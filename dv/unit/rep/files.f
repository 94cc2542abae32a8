+incdir+rtl/include
rtl/units/mb_mbist_rep_load.v
rtl/units/mb_mbist_rep.v
dv/checkers/mb_mbist_rep_chk.sv
dv/unit/rep/tb_rep.sv
