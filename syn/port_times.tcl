# ============================================================================
# port_times.tcl  Unit port times in the timing of the whole block
# ============================================================================

# openroad -exit syn/port_times.tcl, with the variables below in the
# environment. AUD_NETLIST names a netlist of aud_top whose units keep their
# ports.

foreach name {AUD_NETLIST AUD_TOP AUD_SDC AUD_PLATFORM AUD_UNITS AUD_PORT_TIMES AUD_PATHS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "port_times.tcl: $name is not set"
  }
}

# ============================================================================
# Design
# ============================================================================

# Slow corner, the libraries of synthesis
set lib_dir $::env(AUD_PLATFORM)/lib/NLDM
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro [lsort [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib]] {
  read_liberty $macro
}

set lef_dir $::env(AUD_PLATFORM)/lef
read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro [lsort [glob $lef_dir/fakeram7_*.lef $lef_dir/fakeregfile_*.lef]] {
  read_lef $macro
}

read_verilog $::env(AUD_NETLIST)
link_design -hier $::env(AUD_TOP)
read_sdc $::env(AUD_SDC)

# The reset is timed like every other input
if {[llength [get_ports -quiet i_rst_n]]} {
  unset_path_exceptions -from [get_ports i_rst_n]
}

# ============================================================================
# Times at the ports of each unit
# ============================================================================

# Wires are ideal, so a net has one arrival. An input's time is the latest
# arrival at its loads inside the unit. An output's time is the earliest
# required time at a load of its net outside the unit, a top-level port
# included. A time that no path sets is written as none.
proc edge_times {pin} {
  set times {}
  foreach edge {rise fall} {
    set arrival [get_property $pin arrival_max_$edge]
    set slack [get_property $pin slack_max_$edge]
    if {$arrival in {INF -INF} || $slack in {INF -INF}} {
      lappend times {} {}
    } else {
      lappend times $arrival [expr {$arrival + $slack}]
    }
  }
  return $times
}

proc port_time {direction inside_loads inside_drivers outside_loads outside_ports} {
  set worst none
  if {$direction eq "input"} {
    foreach pin $inside_loads {
      foreach edge {rise fall} {
        set arrival [get_property $pin arrival_max_$edge]
        if {$arrival ni {INF -INF} && ($worst eq "none" || $arrival > $worst)} {
          set worst $arrival
        }
      }
    }
    return $worst
  }
  set required {}
  foreach pin $outside_loads {
    foreach {arrival time} [edge_times $pin] {
      if {$time ne ""} {
        lappend required $time
      }
    }
  }
  foreach driver $inside_drivers {
    foreach port $outside_ports {
      foreach edge {rise fall} {
        set arrival [get_property $driver arrival_max_$edge]
        set slack [get_property $port slack_max_$edge]
        if {$arrival ni {INF -INF} && $slack ni {INF -INF}} {
          lappend required [expr {$arrival + $slack}]
        }
      }
    }
  }
  foreach time $required {
    if {$worst eq "none" || $time < $worst} {
      set worst $time
    }
  }
  return $worst
}

# The ports of each unit as synthesis wrote them. The resizer below can add
# ports where it buffers across a unit's border, and those are left out.
set unit_pins [dict create]
foreach unit $::env(AUD_UNITS) {
  set instance u_[string range $unit 4 end]
  if {[llength [get_cells -quiet $instance]] != 1} {
    error "port_times.tcl: no instance $instance of $unit"
  }
  set names [dict create]
  foreach pin [get_pins $instance/*] {
    dict set names [get_full_name $pin] [get_property $pin direction]
  }
  dict set unit_pins $unit $names
}

# ============================================================================
# Buffering
# ============================================================================

# Synthesis leaves the buffering of large nets to layout, and the reset alone
# reaches every register. The resizer buffers them as the layout would, on an
# empty floorplan where every wire is ideal, and with the cells that
# synthesis may use.
initialize_floorplan -utilization 30 -core_space 2 -site asap7sc7p5t
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
report_wns -digits 1
repair_design -pre_placement -buffer_gain 4

# Arrivals are read only once the whole design is timed
report_wns -digits 1
report_tns -digits 1

# The table is written under another name and renamed once complete
file delete -force $::env(AUD_PORT_TIMES)
set times [open $::env(AUD_PORT_TIMES).part w]
puts $times [format "%-8s %-10s %-40s %-9s %s" unit direction port time loads]

foreach unit $::env(AUD_UNITS) {
  set instance u_[string range $unit 4 end]
  set missing [dict get $unit_pins $unit]
  foreach pin [get_pins $instance/*] {
    if {![dict exists $missing [get_full_name $pin]]} {
      continue
    }
    set missing [dict remove $missing [get_full_name $pin]]
    set port [string range [get_full_name $pin] [string length $instance/] end]
    set direction [get_property $pin direction]
    set net [get_nets -quiet -of_objects $pin]
    set inside_loads {}
    set inside_drivers {}
    set outside_loads {}
    set outside_ports {}
    set clock 0
    if {[llength $net]} {
      set members [$net connected_pin_iterator]
      while {[$members has_next]} {
        set member [$members next]
        if {[$member is_hierarchical]} {
          continue
        }
        if {[$member is_top_level_port]} {
          if {[$member is_load]} {
            lappend outside_ports [$member port]
          }
        } elseif {[string first $instance/ [get_full_name $member]] == 0} {
          if {[$member is_load] && [get_property $member is_register_clock]} {
            set clock 1
          } elseif {[$member is_load]} {
            lappend inside_loads $member
          }
          if {[$member is_driver]} {
            lappend inside_drivers $member
          }
        } elseif {[$member is_load]} {
          lappend outside_loads $member
        }
      }
      $members finish
    }
    if {$direction ni {input output}} {
      error "port_times.tcl: $instance/$port is $direction"
    }
    if {$clock} {
      set time clock
    } else {
      set time [port_time $direction $inside_loads $inside_drivers $outside_loads $outside_ports]
    }
    if {$time ni {none clock}} {
      set time [format %.1f $time]
    }
    puts $times [format "%-8s %-10s %-40s %-9s %d" $unit $direction $port $time \
                   [expr {$direction eq "input" ? [llength $inside_loads]
                          : [llength $outside_loads] + [llength $outside_ports]}]]
  }

  # A port that the resizer took away has no time
  foreach name [dict keys $missing] {
    set port [string range $name [string length $instance/] end]
    puts $times [format "%-8s %-10s %-40s %-9s %d" $unit [dict get $missing $name] $port none 0]
  }
}
close $times
file rename -force $::env(AUD_PORT_TIMES).part $::env(AUD_PORT_TIMES)

# ============================================================================
# Paths across the borders
# ============================================================================

# For each unit, the worst path through its ports and every failing one
set paths [open $::env(AUD_PATHS) w]
close $paths
foreach unit $::env(AUD_UNITS) {
  set instance u_[string range $unit 4 end]
  set paths [open $::env(AUD_PATHS) a]
  puts $paths "\n== $unit"
  close $paths
  report_checks -path_delay max -through [get_pins $instance/*] -digits 1 >> $::env(AUD_PATHS)
  report_checks -path_delay max -through [get_pins $instance/*] -slack_max 0 \
    -group_path_count 1000 -format summary -digits 1 >> $::env(AUD_PATHS)
}
