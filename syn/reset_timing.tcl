# Read the constraints again with rst_n timed, as placement has buffered its tree.
set ::env(NDP_RESET_TIMED) 1
read_sdc [file join [file dirname [info script]] ndp.sdc]

# Gates between rst_n and an output port go ahead of the reset tree.
source [file join [file dirname [info script]] reset_ports.tcl]
