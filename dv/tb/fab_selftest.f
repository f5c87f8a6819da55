+incdir+../../rtl/include
+incdir+.
bl2_tb_pkg.sv
bl2_ref_model.sv
bl2_rdie_pkg.sv
bl2_fab_wire.sv
bl2_rdie_bfm.sv
tb_fab_selftest.sv
