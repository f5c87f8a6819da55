-F bl2_mp.f
top/bl2_pnr_top.v
