# Hook after detailed routing: repairs setup and hold on extracted wires,
# routing the changed nets again, because the routed wires take slack that
# the repair after global routing could not see
repair_routed_timing -rounds 3 -setup_margin 5 -hold_margin 5 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]
