# Each corner is timed in a mode of its own, so that the virtual clock of the port
# delays takes the tree latency of that corner. In one mode for both corners a hold
# check of an output at BC was made against the latest tree arrival at WC.
set corners $::env(CORNERS)
set modes_sdc [file join $::env(OBJECTS_DIR) corner_modes.sdc]
write_sdc $modes_sdc

# The scenes that the flow made for its libraries keep a mode without constraints, so
# they check nothing. The scenes of the new modes take their names, and -corner WC or
# BC reaches the new scene.
set_mode libraries
foreach corner $corners {
  read_sdc -mode $corner $modes_sdc
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}

# Commands and the SDC written after each step go to the first corner.
set_mode [lindex $corners 0]
