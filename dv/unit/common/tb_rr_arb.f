../../../rtl/common/bl2_rr_arb.v
../../../rtl/common/bl2_rr_arb_chk.sv
tb_rr_arb.sv
