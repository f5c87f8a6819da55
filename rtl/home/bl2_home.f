+incdir+../include
../common/bl2_fifo.v
../common/bl2_rr_arb.v
../common/bl2_ram_1r1w.v
bl2_home_slice.v
bl2_home_pwb.v
bl2_home_axi.v
