+incdir+../../rtl/include
+incdir+.
+incdir+../tests
bl2_tb_pkg.sv
bl2_ref_model.sv
bl2_sys_model.sv
bl2_core_bfm.sv
bl2_axi_mem.sv
bl2_dma_bfm.sv
bl2_apb_bfm.sv
bl2_watchdog.sv
bl2_fab_wire.sv
bl2_sys_checker.sv
../formal/bl2_link_order_chk.sv
tb_sys.sv
