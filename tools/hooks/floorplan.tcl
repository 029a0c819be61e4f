# port delays on the virtual clock follow the tree's latency from here on; kept in the .odb
align_virtual_clocks -follow
