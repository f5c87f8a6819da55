+incdir+../include
../common/bl2_fifo.v
../common/bl2_rr_arb.v
../common/bl2_ram_1r1w.v
bl2_lfc_trk.v
bl2_lfc_list.v
bl2_lfc_buf.v
bl2_lfc_pick.v
bl2_lfc.v
