+incdir+../include
bl2_ras_count.v
bl2_ras_log.v
bl2_ras.v
