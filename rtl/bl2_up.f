-F bl2_core.f
top/bl2_up_top.v
