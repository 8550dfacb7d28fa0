# the port clock follows the unit's clock tree in every later step, kept in the design database
align_virtual_clocks -follow
