+incdir+../../../rtl/include
../../../rtl/common/bl2_fifo.v
../../../rtl/common/bl2_rr_arb.v
../../../rtl/common/bl2_ram_1r1w.v
../../../rtl/common/bl2_fifo_chk.sv
../../../rtl/common/bl2_rr_arb_chk.sv
../../../rtl/common/bl2_ram_1r1w_chk.sv
../../../rtl/home/bl2_home_pwb.v
../../../rtl/home/bl2_home_pwb_chk.sv
../../../rtl/home/bl2_home_axi.v
../../../rtl/home/bl2_home_axi_chk.sv
../../../rtl/home/bl2_home_slice.v
../../../rtl/home/bl2_home_slice_chk.sv
../../../rtl/io/bl2_io_front.v
../../../rtl/io/bl2_io_front_chk.sv
../../../rtl/io/bl2_io_trk.v
../../../rtl/io/bl2_io_trk_buf.v
../../../rtl/io/bl2_io_trk_drain.v
../../../rtl/io/bl2_io_trk_entry.v
../../../rtl/io/bl2_io_trk_chk.sv
../../../rtl/io/bl2_io_fab_chk.sv
tb_io_path.sv
