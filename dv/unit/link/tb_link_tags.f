-F ../../../rtl/link/bl2_link.f
+incdir+../../tb
../../../rtl/common/bl2_fifo_chk.sv
../../../rtl/common/bl2_rr_arb_chk.sv
../../../rtl/common/bl2_ram_1r1w_chk.sv
../../../rtl/link/bl2_link_chk.sv
../../../rtl/link/bl2_fab_mux_chk.sv
../../tb/bl2_tb_pkg.sv
../../tb/bl2_ref_model.sv
../../tb/bl2_rdie_pkg.sv
../../tb/bl2_rdie_bfm.sv
tb_link_tags.sv
