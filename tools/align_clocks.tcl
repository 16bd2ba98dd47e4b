# ports on virtual clocks are timed against the clock's arrival at the registers, at every step
align_virtual_clocks -follow
