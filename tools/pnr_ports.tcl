# the virtual port clock of the constraints takes the latency of the tree
align_virtual_clocks -follow
