# Each corner is timed in a mode of its own, so that the port clock takes
# the latency of that corner's clock tree. In one mode for both corners the
# virtual clock spans both trees, and every port path is padded for hold at
# one corner against a latency that no neighbour has there.
foreach file $::env(BC_LIB_FILES) {
  if { [lsearch -exact $::env(LIB_FILES) $file] < 0 } {
    read_liberty $file
  }
}

# the constraints as loaded, clock tree latencies included
set constraints $::env(OBJECTS_DIR)/corner_modes.sdc
write_sdc $constraints
foreach corner $::env(PNR_CORNERS) {
  read_sdc -mode $corner $constraints
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}
set_mode [lindex $::env(PNR_CORNERS) 0]

source $::env(PLATFORM_DIR)/setRC.tcl
