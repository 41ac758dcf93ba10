# Hook before the clock tree: the virtual clock of the port delays takes the
# tree's arrival at the registers as its latency, at every later step
align_virtual_clocks -follow
