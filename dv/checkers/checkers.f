dv/checkers/mb_reg_chk.sv
dv/checkers/mb_tap_bridge_chk.sv
dv/checkers/mb_flt_chk.sv
dv/checkers/mb_seq_chk.sv
dv/checkers/mb_top_chk.sv
dv/checkers/mb_sup_chk.sv
dv/checkers/mb_crc_chk.sv
dv/checkers/mb_clk_chk.sv
dv/checkers/mb_mbist_chk.sv
dv/checkers/mb_mbist_rep_chk.sv
dv/checkers/mb_mbist_bira_chk.sv
dv/checkers/mb_col_chk.sv
dv/checkers/mb_lbist_chk.sv
dv/checkers/mb_rts_chk.sv
dv/checkers/mb_tap_chk.sv
dv/checkers/tb_mem_inv_chk.sv
dv/checkers/tb_lbist_inv_chk.sv
dv/checkers/tb_iso_order_chk.sv
dv/checkers/tb_rep_chain_chk.sv
dv/coverage/tb_cover.sv
