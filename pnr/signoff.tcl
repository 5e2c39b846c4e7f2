# Sign-off figures of the routed layout

set signoff_report $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $signoff_report w]

# Report setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup max hold min} {
    puts $channel [format "timing %s %s worst_slack %.1f total_negative_slack %.1f" $corner $check \
      [worst_slack -$side -corner $corner] [total_negative_slack -$side -corner $corner]]
  }
}
puts $channel [format "violations setup %d hold %d" \
  [sta::endpoint_violation_count max] [sta::endpoint_violation_count min]]

# Count the signal nets with two or more pins and no wire
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  if {[$net getITermCount] + [$net getBTermCount] < 2} continue
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "signoff: unrouted net [$net getName]"
  } else {
    incr routed
  }
}
puts $channel "nets routed $routed unrouted $unrouted"

# Report the instances and the area
set block [ord::get_db_block]
puts $channel [format "instances %d" [llength [$block getInsts]]]
puts $channel [format "core_area %.0f die_area %.0f" \
  [expr {[ord::dbu_to_microns 1] ** 2 * [[$block getCoreArea] area]}] \
  [expr {[ord::dbu_to_microns 1] ** 2 * [[$block getDieArea] area]}]]
close $channel

# Write the constraints as the sign-off run holds them, for the port check
write_sdc $::env(REPORTS_DIR)/6_signoff.sdc
puts "signoff: figures in $signoff_report"
