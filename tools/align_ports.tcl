# Port clock of the layout steps

# The flow's PNR_ALIGN_VIRTUAL_CLOCKS=1 left clk_io at 0 ps in every step (LPN-0034), so each step
# aligns it here, after reading the constraints. Unaligned, every input path was padded with hold
# buffers for the whole tree latency, and every output path lost that latency from its budget.
# The flow sources this file in place of the platform's RC settings, so it reads those too.

# One mode holds one latency for clk_io, which then spanned the fast corner's soonest arrival and
# a slow corner arrival (LPN-0102). Every corner of IJ2_CORNERS therefore gets a mode of its own,
# read from the same constraints, and a scene that times that mode with the corner's libraries.
# The configuration leaves the flow's CORNERS unset, because its define_corners would put every
# scene in one mode.
set port_clock_corners $::env(IJ2_CORNERS)
set port_clock_sdc [file join $::env(RESULTS_DIR) $sdc_file]

# Read the libraries that the step has not read
foreach corner $port_clock_corners {
  foreach library $::env(${corner}_LIB_FILES) {
    if {$library ni $::env(LIB_FILES)} {
      read_liberty $library
    }
  }
}

# Build a mode and a scene per corner
# The first mode replaces the one that the step read, whose constraints are dropped (STA-3451).
foreach corner $port_clock_corners {
  read_sdc -mode $corner $port_clock_sdc
}
foreach corner $port_clock_corners {
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}
set_scene [lindex $port_clock_corners 0]

# Name the corners for the rest of the step
# The flow's reports give report_power a corner only from CORNERS, and with two scenes it needs one
# (STA-0103), so the variable is set here, after the libraries are read.
set ::env(CORNERS) $port_clock_corners

# Set wire values for every scene
source $::env(PLATFORM_DIR)/setRC.tcl

# Align each mode's clk_io with its own scene, from the soonest to the last late arrival
align_virtual_clocks -follow -late_arrivals
