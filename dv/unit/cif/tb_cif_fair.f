-F ../../../rtl/cif/bl2_cif.f
../../../rtl/common/bl2_rr_arb_chk.sv
../../../rtl/cif/bl2_cif_chk.sv
tb_cif_fair.sv
