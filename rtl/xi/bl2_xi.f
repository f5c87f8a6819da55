+incdir+../include
../common/bl2_rr_arb.v
bl2_xi.v
