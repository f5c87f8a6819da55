-F ../../../rtl/cif/bl2_cif.f
../../../rtl/common/bl2_fifo_chk.sv
../../../rtl/common/bl2_rr_arb_chk.sv
../../../rtl/cif/bl2_cif_chk.sv
tb_cif.sv
