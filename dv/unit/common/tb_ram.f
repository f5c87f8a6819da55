../../../rtl/common/bl2_ram_sp.v
../../../rtl/common/bl2_ram_1r1w.v
../../../rtl/common/bl2_ram_sp_chk.sv
../../../rtl/common/bl2_ram_1r1w_chk.sv
tb_ram.sv
