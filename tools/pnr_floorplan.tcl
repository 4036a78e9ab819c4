# Router hook after the floorplan: the virtual clock of the port delays takes
# the arrival of the clock at the registers as its latency, at every later step
align_virtual_clocks -follow
