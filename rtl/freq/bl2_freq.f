+incdir+../include
../common/bl2_fifo.v
../common/bl2_rr_arb.v
bl2_freq.v
bl2_freq_trk.v
bl2_freq_send.v
bl2_freq_rx.v
bl2_freq_combine.v
bl2_freq_co.v
bl2_freq_evt.v
bl2_freq_to.v
bl2_freq_tolog.v
bl2_freq_fv.v
bl2_freq_query.v
bl2_freq_credit.v
bl2_freq_co_to.v
