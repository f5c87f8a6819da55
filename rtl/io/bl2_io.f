+incdir+../include
../common/bl2_fifo.v
../common/bl2_rr_arb.v
../common/bl2_ram_1r1w.v
bl2_io_front.v
bl2_io_trk.v
bl2_io_trk_buf.v
bl2_io_trk_drain.v
bl2_io_trk_entry.v
