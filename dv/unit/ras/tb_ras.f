-F ../../../rtl/ras/bl2_ras.f
../../../rtl/ras/bl2_ras_chk.sv
tb_ras.sv
