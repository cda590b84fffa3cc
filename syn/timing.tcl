# =============================================================================
# timing.tcl
# Slow-corner timing of one synthesized netlist
# =============================================================================

set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# -----------------------------------------------------------------------------
# Libraries and netlist
# -----------------------------------------------------------------------------

read_lef $pdk/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $pdk/sg13g2_stdcell/lef/sg13g2_stdcell.lef
# Every macro has one LEF, with the bit-mask name or without it (2P 64x22,
# 2P 64x32, 1P 8192x32), so all are read.
foreach lef [lsort [glob $pdk/sg13g2_sram/lef/RM_IHPSG13_*.lef]] {
  read_lef $lef
}
foreach lib $::env(TIMING_LIBS) {
  read_liberty $lib
}
read_verilog $::env(TIMING_NETLIST)
link_design $::env(TIMING_TOP)
read_sdc $::env(TIMING_SDC)

# Abc leaves high-fanout nets unbuffered. Gain-based buffering before
# placement stands in for the flow's repair, and wires come from the
# wire-load model because nothing is placed yet.
set_max_fanout 16 [current_design]
repair_design -pre_placement

# The buffered netlist is kept, and its extracted timing model stands in
# for the unit in the timing of the whole encoder.
if {[info exists ::env(TIMING_REPAIRED)]} {
  write_verilog $::env(TIMING_REPAIRED)
  set model [file join [file dirname $::env(TIMING_REPAIRED)] model.lib]
  if {[catch {write_timing_model -library_name $::env(TIMING_TOP)_model \
                -cell_name $::env(TIMING_TOP) $model} message]} {
    file delete -force $model
    puts "model: $message"
  } else {
    # Ports of interface arrays (lanes\[0\].blk) are written with escaped
    # brackets, which the Liberty reader refuses in a bus type. They become
    # lanes_0_.blk here and in the glue netlist of the whole encoder.
    set file [open $model r]
    set text [read $file]
    close $file
    regsub -all {([A-Za-z_][A-Za-z0-9_]*)\\\[([0-9]+)\\\]\.} $text {\1_\2_.} text
    set file [open $model w]
    puts -nonewline $file $text
    close $file
  }
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

puts "==== setup"
report_checks -path_delay max -group_path_count 1 -digits 3 -fields {fanout}
puts "==== hold"
report_checks -path_delay min -group_path_count 1 -digits 3
puts "==== summary"
report_worst_slack -max -digits 3
report_worst_slack -min -digits 3
report_tns -digits 3
report_design_area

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

puts "==== names"
set worst [lindex [find_timing_paths -path_delay max -group_path_count 1] 0]
set launch ""
foreach pin [lreverse [[$worst path] pins]] {
  if {[get_full_name $pin] ne $clock_port} {
    set launch $pin
    break
  }
}
puts "start [register_name $launch]"
puts "end [register_name [$worst pin]]"
puts "==== end"
