+incdir+../../../rtl/include
../../../rtl/fsnp/bl2_fsnp_wb.v
tb_fsnp_wb.sv
