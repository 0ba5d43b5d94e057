# the virtual clock of the port delays takes the clock tree's latency at every later step
align_virtual_clocks -follow
