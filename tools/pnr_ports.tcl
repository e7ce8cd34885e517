# Port clock alignment
# The virtual clock of the port delays takes the tree's insertion delay as
# source latency, in this step and in every later one.
align_virtual_clocks -follow
