+incdir+../include
../common/bl2_fifo.v
../common/bl2_rr_arb.v
../common/bl2_ram_1r1w.v
bl2_io_front.v
bl2_io_trk.v
