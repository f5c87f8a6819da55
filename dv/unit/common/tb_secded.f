../../../rtl/common/bl2_secded_enc.v
../../../rtl/common/bl2_secded_dec.v
../../../rtl/common/bl2_secded_chk.sv
tb_secded.sv
