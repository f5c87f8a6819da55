-F bl2_mp.f
top/bl2_formal_top.v
