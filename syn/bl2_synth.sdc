# RESET BEFORE PLACEMENT
# The reset tree is unbuffered until placement, so synthesis times data pins only. The layout
# flow reads the base constraints alone and checks reset recovery and removal on the buffered tree.
set_false_path -from [get_ports rst_n]
