# A virtual clock has one latency in a mode. With both corners in one mode, the port clock
# spans the fast and the slow tree, so each corner gets a mode with the same constraints,
# and the port clock follows that corner's tree alone.
set constraints [file join $::env(OBJECTS_DIR) corner_modes_[pid].sdc]
write_sdc $constraints
foreach corner $::ndp_corners {
  read_sdc -mode [string tolower $corner] $constraints
}
foreach corner $::ndp_corners {
  define_scene $corner -mode [string tolower $corner] -liberty $::env(${corner}_LIB_FILES)
}
set_scene [lindex $::ndp_corners 0]
file delete $constraints

set ::env(CORNERS) $::ndp_corners
set ::env(LIB_FILES) $::ndp_lib_files
source $::env(PLATFORM_DIR)/setRC.tcl
