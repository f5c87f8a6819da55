# RESET BEFORE PLACEMENT
# The reset tree is unbuffered until placement, so synthesis times data pins only. The layout
# flow reads the base constraints alone and checks reset recovery and removal on the buffered tree.
set_false_path -from [get_ports rst_n]

# SLEW LIMIT
# The library's own transition limit, set on the design so that synthesis buffers wide nets
# itself. Without it those nets are left to the layout, and the synthesized netlist is timed with
# slews of up to 2.8 ns on them.
set_max_transition 320 [current_design]
