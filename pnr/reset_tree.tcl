# Placement has buffered the resets by now, so from the clock tree on they are timed
# like the data inputs. The SDC adds only their delays when LAYOUT_RESET_TREE is set.
set ::env(LAYOUT_RESET_TREE) 1
read_sdc [file join [file dirname [info script]] unit.sdc]

source [file join [file dirname [info script]] corner_modes.tcl]
