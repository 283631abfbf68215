# The port delays of syn/ndp.sdc are on a virtual clock. Its latency follows the
# unit's own clock tree at every step, and the setting is kept in the design.
align_virtual_clocks -follow
