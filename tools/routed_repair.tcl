# Timing repair after detailed routing, on extracted parasitics
#
# The flow's last repair works on the global-route estimate. On the aligner
# that estimate put the clock tree 85 to 130 ps later and a long read-data
# wire about 100 ps slower than extraction after detailed routing did, so
# hold that the repair had closed came out negative at sign-off. Here we
# extract the routed design, pad what still misses and route it again. The
# detailed router gets the flow's own options, which the step holds.

set margin 0
if { [env_var_exists_and_non_empty HOLD_SLACK_MARGIN] } {
  set margin $::env(HOLD_SLACK_MARGIN)
}

repair_routed_timing \
  -hold_margin $margin \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args $::all_args
