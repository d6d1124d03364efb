# FULL-SIZE NETLIST at one corner
# Environment: PORT_TIMES_LIBS, PORT_TIMES_NETLIST, PORT_TIMES_SDC, PORT_TIMES_DELAY (max or
# min) and PORT_TIMES_OUT.
foreach lib $::env(PORT_TIMES_LIBS) {
  read_liberty $lib
}
read_verilog $::env(PORT_TIMES_NETLIST)
link_design -hier jmm_top
read_sdc $::env(PORT_TIMES_SDC)

set delay $::env(PORT_TIMES_DELAY)
set units {u_txm u_rxm u_tas u_csr g_tsu.u_tsu u_crc_tx u_crc_rx u_vfy}

# Times of a port, taken on the cells inside the unit
# Hierarchical pins carry no slack of their own, so an input is timed at the cells that read it
# and an output at the cell that drives it. Rise and fall are kept apart until the arrival and
# the required time are found, then the latest arrival and the earliest required time (the
# reverse for min delays) give the port's slack.
proc port_times {leaves delay} {
  set arrival {}
  set required {}
  foreach leaf $leaves {
    foreach edge {rise fall} {
      set a [get_property $leaf arrival_${delay}_$edge]
      set s [get_property $leaf slack_${delay}_$edge]
      if {$a eq "" || $s eq "" || abs($s) > 1e20 || abs($a) > 1e20} { continue }
      if {$delay eq "max"} {
        set r [expr {$a + $s}]
        if {$arrival eq "" || $a > $arrival} { set arrival $a }
        if {$required eq "" || $r < $required} { set required $r }
      } else {
        set r [expr {$a - $s}]
        if {$arrival eq "" || $a < $arrival} { set arrival $a }
        if {$required eq "" || $r > $required} { set required $r }
      }
    }
  }
  if {$arrival eq ""} { return {} }
  if {$delay eq "max"} {
    return [list $arrival [expr {$required - $arrival}]]
  }
  return [list $arrival [expr {$arrival - $required}]]
}

# ONE LINE PER UNIT PIN
# Instance, pin, direction, net, the direction of the block port on that net or 'net', then
# arrival and slack where a path is timed.
set out [open $::env(PORT_TIMES_OUT) w]
foreach inst $units {
  foreach pin [get_pins $inst/*] {
    set name [get_full_name $pin]
    set local [string range $name [expr {[string length $inst] + 1}] end]
    set direction [get_property $pin direction]
    set net [$pin net]
    set net_name [get_full_name $net]

    set kind net
    set block_port [get_ports -quiet $net_name]
    if {[llength $block_port] > 0} {
      set kind [get_property $block_port direction]
    }

    # Cells of this unit on the net: readers of an input, the driver of an output
    set leaves {}
    set iterator [$net connected_pin_iterator]
    while {[$iterator has_next]} {
      set leaf [$iterator next]
      if {[get_property $leaf is_hierarchical]} { continue }
      if {![string match "$inst/*" [get_full_name $leaf]]} { continue }
      set leaf_direction [get_property $leaf direction]
      if {($direction eq "input" && $leaf_direction eq "input")
          || ($direction eq "output" && $leaf_direction eq "output")} {
        lappend leaves $leaf
      }
    }
    $iterator finish

    puts $out [string trim "$inst $local $direction $net_name $kind [port_times $leaves $delay]"]
  }
}
close $out
