# Layout hook after the floorplan

# Time the ports from the clock tree's arrival at the registers, in every later step
align_virtual_clocks -follow
