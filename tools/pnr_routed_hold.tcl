# Hold repair on extracted wires after the router, only where hold fails there.
#
# The stock flow last repairs hold on global routes. The detailed routes can
# then cost some tens of picoseconds of hold at the slow corner on input
# paths, which the ports' one virtual-clock latency holds against the late
# branches of the tree. A unit that meets hold after the router is left as
# it is.
extract_parasitics -for_timing -ext_model_file $::env(RCX_RULES)
if {[worst_slack -min] < 0} {
  repair_routed_timing -skip_design -skip_layers -hold_margin 5 \
    -extract_args [list -ext_model_file $::env(RCX_RULES)] \
    -route_args $::env(DETAILED_ROUTE_ARGS)
}
