+incdir+../include
../common/bl2_fifo.v
../common/bl2_ram_1r1w.v
../common/bl2_rr_arb.v
bl2_fsnp.v
bl2_fsnp_intake.v
bl2_fsnp_sq.v
bl2_fsnp_pass.v
bl2_fsnp_trk.v
bl2_fsnp_send.v
bl2_fsnp_to.v
bl2_fsnp_co.v
