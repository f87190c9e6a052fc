# timing groups on output pins in the platform libraries
suppress_msg 1212

foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)

# rst_n is left out because synthesis does not buffer its fanout tree.
# It is timed from placement on, once repair_design has built the tree.
set_false_path -from [get_ports -quiet rst_n]

# a hierarchical netlist names instances with '/', a flat one with '.'
proc flat_name {name} {
  return [string map {/ .} $name]
}

proc unit_of {name} {
  if {[regexp {^(u_[A-Za-z0-9_]+)[./]} $name match unit]} {
    return $unit
  }
  return $::env(SYN_TOP)
}

proc pin_name {pin} {
  set name [flat_name [get_full_name $pin]]
  regsub -all {\$_[A-Z0-9_]+_} $name {} name
  return $name
}

proc worst_path {from to} {
  if {[llength $from] == 0 || [llength $to] == 0} {
    return ""
  }
  set paths [find_timing_paths -path_delay max -from $from -to $to]
  if {[llength $paths] == 0} {
    return ""
  }
  set path [lindex $paths 0]
  return [list [get_property $path slack] \
    [pin_name [get_property $path startpoint]] [pin_name [get_property $path endpoint]]]
}

# size
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set launch_pins [all_registers -clock_pins]
set capture_pins [all_registers -data_pins]
set leaf_cells {}
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set lib_cell [get_lib_cells -of_objects $inst]
  lappend leaf_cells $inst
  set area [get_property $lib_cell area]
  if {[string match fakeregfile_* [get_name $lib_cell]]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
    foreach pin [get_pins -of_objects $inst -filter "direction == input"] {
      if {[regexp {/[rw]clk$} [get_full_name $pin]]} {
        lappend launch_pins $pin
      } else {
        lappend capture_pins $pin
      }
    }
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}

# summary
set wns [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]
puts [format "%-22s %s" design $::env(SYN_TOP)]
puts [format "%-22s %.0f ps" "worst setup slack" $wns]
puts [format "%-22s %.0f ps" "total negative slack" $tns]
set internal [worst_path $launch_pins $capture_pins]
if {$internal ne ""} {
  puts [format "%-22s %.0f ps (%s -> %s)" "register to register" {*}$internal]
}
puts [format "%-22s %d" "standard cells" $cells]
puts [format "%-22s %d" "macros" $macros]
puts [format "%-22s %.1f um2" "standard cell area" $cell_area]
puts [format "%-22s %.1f um2" "macro area" $macro_area]
puts [format "%-22s %.1f um2" "total area" [expr {$cell_area + $macro_area}]]

# worst endpoints by unit
set rows [dict create]
set paths [find_timing_paths -path_delay max -group_path_count 20 -endpoint_path_count 1 -sort_by_slack]
foreach path [lrange $paths 0 19] {
  set end [pin_name [get_property $path endpoint]]
  set start [pin_name [get_property $path startpoint]]
  set slack [get_property $path slack]
  dict lappend rows [unit_of $end] [list $slack $start $end]
}
puts ""
puts "worst setup endpoints, slow corner"
dict for {unit paths} $rows {
  puts ""
  puts "$unit"
  foreach row $paths {
    lassign $row slack start end
    puts [format "  %8.0f ps  %s -> %s" $slack $start $end]
  }
}

# named paths
source [file join [file dirname [info script]] paths.tcl]
puts ""
puts "named paths, slow corner"
set missing 0
foreach {label module start_pattern end_pattern} $named_paths {
  set starts {}
  set ends {}
  foreach inst $leaf_cells {
    set name [flat_name [get_full_name $inst]]
    if {[regexp $start_pattern $name]} {
      lappend starts $inst
    }
    if {[regexp $end_pattern $name]} {
      lappend ends $inst
    }
  }
  if {[llength $starts] == 0 || [llength $ends] == 0} {
    # a unit run holds only its own named paths
    if {$::env(SYN_TOP) eq "mpf_top" || $::env(SYN_TOP) eq $module} {
      puts [format "  %-32s not found in the netlist" $label]
      incr missing
    }
    continue
  }
  set worst [worst_path $starts $ends]
  if {$worst eq ""} {
    puts [format "  %-32s no path" $label]
  } else {
    puts [format "  %-32s %6.0f ps  %s -> %s" $label {*}$worst]
  }
}

if {$missing > 0} {
  puts "named paths: $missing not found"
  exit 1
}
