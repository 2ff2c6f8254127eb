# Route-stage hook of the flow (POST_DETAIL_ROUTE_TCL, set by pnr.sh): laypnr's timing repair on
# extracted wires, with the margins of syn/config.mk, then a design rule check of the repaired
# routes in place of the router's own report, which predates the repair.

foreach name {ROUTED_SETUP_MARGIN ROUTED_HOLD_MARGIN RCX_RULES REPORTS_DIR} {
  if { ![info exists ::env($name)] || $::env($name) eq "" } {
    error "pnr_routed_repair.tcl: $name is not set"
  }
}

repair_routed_timing -setup_margin $::env(ROUTED_SETUP_MARGIN) \
  -hold_margin $::env(ROUTED_HOLD_MARGIN) -extract_args [list -ext_model_file $::env(RCX_RULES)]

drt::check_drc -output_file $::env(REPORTS_DIR)/5_route_drc.rpt
