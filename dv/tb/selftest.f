+incdir+../../rtl/include
+incdir+.
bl2_tb_pkg.sv
bl2_ref_model.sv
bl2_core_bfm.sv
bl2_axi_mem.sv
bl2_dma_bfm.sv
bl2_watchdog.sv
tb_bfm_selftest.sv
