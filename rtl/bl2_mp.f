-F bl2_core.f
top/bl2_mp_top.v
