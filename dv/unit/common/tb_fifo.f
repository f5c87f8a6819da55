../../../rtl/common/bl2_fifo.v
../../../rtl/common/bl2_fifo_chk.sv
tb_fifo.sv
