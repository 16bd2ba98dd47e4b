# one mode per corner, each timing the same constraints on its own libraries
set mode_sdc [file tempfile mode_sdc_name .sdc]
close $mode_sdc
write_sdc $mode_sdc_name

foreach mode_corner $::env(TIMING_CORNERS) {
  set mode_libs $::env(${mode_corner}_LIB_FILES)
  foreach mode_lib $mode_libs {
    if { [lsearch -exact $::env(LIB_FILES) $mode_lib] < 0 } {
      read_liberty $mode_lib
    }
  }
  read_sdc -mode $mode_corner $mode_sdc_name
  define_scene $mode_corner -mode $mode_corner -liberty $mode_libs
}
file delete $mode_sdc_name

# the flow's reports name each corner from CORNERS, which is left unset until the libraries are read
set ::env(CORNERS) $::env(TIMING_CORNERS)

# wire values again, for the new scenes
if { [env_var_exists_and_non_empty LAYER_PARASITICS_FILE] } {
  source $::env(LAYER_PARASITICS_FILE)
} else {
  source $::env(PLATFORM_DIR)/setRC.tcl
}
