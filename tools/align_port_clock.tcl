# Flow hook after the floorplan: the virtual port clock follows the tree
# The constraints give port delays against a virtual copy of the clock. Its
# latency is kept at the arrival of the clock at our registers from here on,
# so port paths are timed as paths between flops of one tree. The setting is
# kept in the layout database, so every later step and report follows it.
align_virtual_clocks -follow
