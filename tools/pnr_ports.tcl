# Floorplan hook of make pnr: the ports' virtual clock takes the arrival of the unit's own
# clock tree as its latency, at every later step and in every SDC written
align_virtual_clocks -follow
