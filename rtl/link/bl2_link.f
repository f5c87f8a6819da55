+incdir+../include
../common/bl2_fifo.v
../common/bl2_rr_arb.v
../common/bl2_wait_batch.v
../common/bl2_ram_1r1w.v
../common/bl2_secded_enc.v
../common/bl2_secded_dec.v
../common/bl2_crc16.v
bl2_link_init.v
bl2_link_tx.v
bl2_link_rx.v
bl2_link.v
bl2_fab_mux.v
