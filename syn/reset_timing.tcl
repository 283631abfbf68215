# Read the constraints again with rst_n timed, as placement has buffered its tree.
set ::env(NDP_RESET_TIMED) 1
set constraints [file join [file dirname [info script]] ndp.sdc]
set modes [get_modes]
if {[llength $modes] > 1} {
  foreach mode $modes {
    read_sdc -mode [get_name $mode] $constraints
  }
} else {
  read_sdc $constraints
}

# Gates between rst_n and an output port go ahead of the reset tree.
source [file join [file dirname [info script]] reset_ports.tcl]
