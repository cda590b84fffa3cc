# =============================================================================
# timing_top.tcl
# Slow-corner timing of the encoder from unit timing models
# =============================================================================

# -----------------------------------------------------------------------------
# Libraries, unit models and glue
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

# Each unit is one cell of its extracted model, so the paths reported here
# are those that cross a unit boundary or reach a top-level port. The nets
# between units carry the pin loads of the models and no wire.
puts "==== setup"
report_checks -path_delay max -group_path_count 1 -digits 3 -fields {fanout}
puts "==== hold"
report_checks -path_delay min -group_path_count 1 -digits 3
puts "==== summary"
report_worst_slack -max -digits 3
report_worst_slack -min -digits 3
report_tns -digits 3

# A path starts or ends at a pin of a unit model, a top-level port or a
# glue flop, which carries its register name on its output net.
proc register_name {pin} {
  set name [get_full_name $pin]
  if {[get_ports -quiet $name] != ""} {
    return $name
  }
  set cell [get_cells -quiet -of_objects $pin]
  if {![string match sg13g2_* [get_name [lindex [get_lib_cells -of_objects $cell] 0]]]} {
    return $name
  }
  set outputs [get_pins -quiet -of_objects $cell -filter "direction == output"]
  if {[llength $outputs] == 0} {
    return $name
  }
  return [get_full_name [get_nets -of_objects [lindex $outputs 0]]]
}

# The clock pin of a unit model is skipped, so that a path is named by the
# unit output it leaves from.
proc launch_pin {path} {
  global clock_port
  set pins [lreverse [[$path path] pins]]
  if {[get_full_name [lindex $pins 0]] eq $clock_port} {
    set pins [lrange $pins 1 end]
  }
  if {[string match */clk [get_full_name [lindex $pins 0]]] && [llength $pins] > 1} {
    return [lindex $pins 1]
  }
  return [lindex $pins 0]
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
