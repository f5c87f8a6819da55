-F ../../../rtl/link/bl2_link.f
../../../rtl/common/bl2_fifo_chk.sv
../../../rtl/common/bl2_rr_arb_chk.sv
../../../rtl/common/bl2_ram_1r1w_chk.sv
../../../rtl/link/bl2_link_chk.sv
../../formal/bl2_link_order_chk.sv
tb_link_wire.sv
tb_link_pair.sv
tb_link_fair.sv
