../../../rtl/common/bl2_crc16.v
tb_crc16.sv
