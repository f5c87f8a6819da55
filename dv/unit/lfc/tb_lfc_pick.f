+incdir+../../../rtl/include
../../../rtl/common/bl2_rr_arb.v
../../../rtl/common/bl2_rr_arb_chk.sv
../../../rtl/lfc/bl2_lfc_pick.v
../../../rtl/lfc/bl2_lfc_pick_chk.sv
tb_lfc_pick.sv
