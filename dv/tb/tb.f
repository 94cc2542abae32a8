+incdir+rtl/include
+incdir+dv/tests
+incdir+dv/model
dv/model/mb_tlm.sv
dv/tb/tb_print.sv
dv/bfm/mb_apb_master.sv
dv/bfm/mb_ahb_mem_bfm.sv
dv/bfm/mb_adc_bfm.sv
dv/bfm/mb_clk_src_bfm.sv
dv/bfm/mb_sram_bfm.sv
dv/bfm/mb_iso_bfm.sv
dv/bfm/mb_jtag_bfm.sv
dv/cut/mb_cut_cg.v
dv/cut/mb_cut_mac_crc.v
dv/cut/mb_cut_domain.v
dv/tb/tb_scan_domain.sv
dv/tb/tb_top.sv
