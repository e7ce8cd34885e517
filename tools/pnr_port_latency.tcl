# Port clock latency
# Stop following the tree and give the port clock one source latency, half
# way between the tree's soonest arrival (fast corner) and its latest (slow
# corner). Left as early and late values, that spread counted as skew on
# every path between two ports, and the slow corner's arrival was held
# against the outputs at the fast corner. One value must serve both corners,
# so repair pads the inputs for hold at the slow corner and the outputs at
# the fast one, each by about half the spread.
align_virtual_clocks -stop

set sdc_copy $::env(OBJECTS_DIR)/port_latency.sdc
write_sdc $sdc_copy
set handle [open $sdc_copy]
set sdc_text [read $handle]
close $handle

foreach clock [all_clocks] {
  if {[get_property $clock is_virtual] != 1} {
    continue
  }
  set name [get_full_name $clock]
  set pattern "set_clock_latency -source -(early|late) (\[-0-9.\]+) \\\[get_clocks \\{$name\\}\\\]"
  set latency [dict create]
  foreach {line edge value} [regexp -all -inline $pattern $sdc_text] {
    dict set latency $edge $value
  }
  if {![dict exists $latency early] || ![dict exists $latency late]} {
    error "no early and late source latency of $name in $sdc_copy"
  }
  set early [dict get $latency early]
  set late [dict get $latency late]
  set middle [format %.4f [expr {0.5 * ($early + $late)}]]
  set_clock_latency -source $middle $clock
  puts "Port clock $name: source latency $middle, between $early and $late"
}

# Hold repair with room for the port padding
# The flow's own repair after global routing stops once its new buffers
# reach a fifth of the design, and the outputs alone need about half the
# corners' spread each at the fast corner, so this pass, before global
# routing, may add up to two fifths.
estimate_parasitics -placement

# Extra hold padding of the outputs
# Pad the outputs for hold by 60 ps more than the rest, through the
# uncertainty from the block's clock to the port clock, then take that back
# so that later steps and reports time the constraints as written. At the
# fast corner every output carries the routed tree's difference from the
# placement estimate against the one port latency, and the common margin
# left outputs of the mono block up to 24 ps short.
set port_clock [get_clocks aclk_ports]
set block_clock [get_clocks aclk]
set_clock_uncertainty -hold -from $block_clock -to $port_clock 100
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 40 -verbose
unset_clock_uncertainty -hold -from $block_clock -to $port_clock
detailed_placement
