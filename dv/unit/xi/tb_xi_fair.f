-F ../../../rtl/xi/bl2_xi.f
../../../rtl/common/bl2_rr_arb_chk.sv
../../../rtl/xi/bl2_xi_chk.sv
tb_xi_fair.sv
