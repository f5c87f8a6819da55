+incdir+../../rtl/include
+incdir+.
+incdir+../tests
bl2_tb_pkg.sv
bl2_ref_model.sv
bl2_rdie_pkg.sv
bl2_fab_wire.sv
bl2_rdie_bfm.sv
bl2_core_bfm.sv
bl2_axi_mem.sv
bl2_dma_bfm.sv
bl2_apb_bfm.sv
bl2_watchdog.sv
bl2_port_checker.sv
bl2_known_checker.sv
tb_top.sv
