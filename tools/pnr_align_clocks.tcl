# Port clock that follows the clock tree
align_virtual_clocks -follow
