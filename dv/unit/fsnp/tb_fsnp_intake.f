+incdir+../../../rtl/include
../../../rtl/common/bl2_fifo.v
../../../rtl/common/bl2_rr_arb.v
../../../rtl/link/bl2_fab_mux.v
../../../rtl/fsnp/bl2_fsnp_sq.v
../../../rtl/fsnp/bl2_fsnp_intake.v
../../../rtl/common/bl2_fifo_chk.sv
../../../rtl/common/bl2_rr_arb_chk.sv
../../../rtl/link/bl2_fab_mux_chk.sv
../../../rtl/fsnp/bl2_fsnp_intake_chk.sv
../../../rtl/fsnp/bl2_fsnp_sq_chk.sv
tb_fsnp_intake.sv
