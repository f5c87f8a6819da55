-F ../../../rtl/lfc/bl2_lfc.f
../../../rtl/common/bl2_fifo_chk.sv
../../../rtl/common/bl2_rr_arb_chk.sv
../../../rtl/common/bl2_ram_1r1w_chk.sv
../../../rtl/lfc/bl2_lfc_chk.sv
../../../rtl/lfc/bl2_lfc_pick_chk.sv
tb_lfc.sv
