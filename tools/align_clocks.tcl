# ports on virtual clocks are timed against the clock's arrival at the registers, at every step,
# in each mode from the tree of that mode's own corner
align_virtual_clocks -follow
