# A module laid out alone registers many inputs straight from its ports, and
# its own clock tree can be far deeper than the one the SDC's minimum input
# delay is taken from. Hold repair then needs more buffers than the flow's
# default limit of 20% of the instances, so the limit is raised here. No
# timing constraint or margin changes.
rename repair_timing_helper repair_timing_helper_flow

proc repair_timing_helper { args } {
  repair_timing_helper_flow {*}$args -max_buffer_percent 100
}
