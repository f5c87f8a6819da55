+incdir+../include
../common/bl2_fifo.v
../common/bl2_rr_arb.v
../common/bl2_wait_batch.v
bl2_cif_ingress.v
bl2_cif_egress.v
bl2_cif_xi.v
bl2_cif.v
