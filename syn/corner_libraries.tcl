source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# The libraries of every corner are read here without corners, and the flow's own
# reading is skipped, because corner_modes.tcl gives each corner a mode and scene of its own.
foreach corner $::env(CORNERS) {
  foreach file $::env(${corner}_LIB_FILES) {
    read_liberty $file
  }
}
set ::ndp_corners $::env(CORNERS)
set ::ndp_lib_files $::env(LIB_FILES)
set ::env(CORNERS) ""
set ::env(LIB_FILES) ""
