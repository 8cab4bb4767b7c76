# The virtual clock of the port delays takes the latency of the clock tree at every
# step, kept in the database from here on.
align_virtual_clocks -follow
