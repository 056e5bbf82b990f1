# Hold repair after global routing aims above zero by BMB_GRT_HOLD_MARGIN ps
if {[info exists ::env(BMB_GRT_HOLD_MARGIN)] && $::env(BMB_GRT_HOLD_MARGIN) ne ""} {
  set ::env(HOLD_SLACK_MARGIN) $::env(BMB_GRT_HOLD_MARGIN)
  puts "pnr_grt: hold margin $::env(HOLD_SLACK_MARGIN) ps for the repair after global routing"
}
