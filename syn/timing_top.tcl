# =============================================================================
# timing_top.tcl
# Slow-corner timing of the assembled encoder netlist
# =============================================================================

# -----------------------------------------------------------------------------
# Libraries and netlists
# -----------------------------------------------------------------------------

foreach lib $::env(TIMING_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(TIMING_NETLIST) {
  read_verilog $netlist
}
link_design $::env(TIMING_TOP)
read_sdc $::env(TIMING_SDC)

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

# Unit netlists arrive buffered from their own timing runs. Only the nets
# between units are left as written, and each drives a few unit ports.
puts "==== setup"
report_checks -path_delay max -group_path_count 1 -digits 3 -fields {fanout}
puts "==== hold"
report_checks -path_delay min -group_path_count 1 -digits 3
puts "==== summary"
report_worst_slack -max -digits 3
report_worst_slack -min -digits 3
report_tns -digits 3

# Flops carry their register name on the output net, not on the instance.
proc register_name {pin} {
  set name [get_full_name $pin]
  if {[get_ports -quiet $name] != ""} {
    return $name
  }
  set cell [get_cells -quiet -of_objects $pin]
  if {[string match RM_IHPSG13_* [get_name [lindex [get_lib_cells -of_objects $cell] 0]]]} {
    return [get_full_name $cell]
  }
  set outputs [get_pins -quiet -of_objects $cell -filter "direction == output"]
  if {[llength $outputs] == 0} {
    return $name
  }
  return [get_full_name [get_nets -of_objects [lindex $outputs 0]]]
}

proc launch_pin {path} {
  global clock_port
  foreach pin [lreverse [[$path path] pins]] {
    if {[get_full_name $pin] ne $clock_port} {
      return $pin
    }
  }
  return ""
}

# The worst path to each of the worst endpoints, one line each
puts "==== names"
set paths [find_timing_paths -path_delay max -group_path_count 40 -endpoint_path_count 1]
set worst [lindex $paths 0]
puts "start [register_name [launch_pin $worst]]"
puts "end [register_name [$worst pin]]"
puts "==== paths"
foreach path $paths {
  puts [format "path %s %s %s" [sta::format_time [$path slack] 3] [register_name [launch_pin $path]] [register_name [$path pin]]]
}
puts "==== end"
