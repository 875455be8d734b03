# OpenSTA setup check of a synthesized netlist at the slow corner.
# Environment: VG_TOP, VG_LIBS (Liberty files), VG_NETLIST, VG_SDC, VG_REPORT (full path
# report), VG_UNIT (label for the summary lines).
# Prints two lines per capturing clock: the worst setup path ending at its registers or
# output ports ("all"), and the worst register-to-register one ("reg"), each with slack
# (ps), logic levels (cells between start and end point) and start and end points. Then
# the count of unconstrained endpoints, of ports without an input or output delay
# (syn/vg_port_check.tcl) and of clock-domain crossing paths that no maximum-delay bound
# covers (each listed). Exits with 1 on a negative setup slack, an unconstrained endpoint,
# a port without a delay or an uncovered crossing.
# Before placement only data pins are timed: the reset nets are not buffered yet, so
# recovery and removal are checked after layout (syn/pnr_signoff.tcl, syn/pnr_check.sh).
# 1212: Liberty notes; 1010: no common period between two clocks (every crossing between
# them is bounded by a maximum delay, and a path that is not is listed below).
suppress_msg 1212 1010
foreach l $::env(VG_LIBS) {
  read_liberty $l
}
read_verilog $::env(VG_NETLIST)
link_design $::env(VG_TOP)
read_sdc $::env(VG_SDC)
set sta_recovery_removal_checks_enabled 0
# Unclocked registers, unconstrained endpoints, loops: listed here and in the report.
with_output_to_variable setup_msgs {
  check_setup -verbose -unconstrained_endpoints -no_clock -loops -generated_clocks
}
puts -nonewline $setup_msgs
# Ports without an input or output delay: listed, and counted below.
source [file join $::env(VG_SDC_DIR) vg_port_check.tcl]
set port_bits [vg_port_check]

report_checks -path_delay max -group_path_count 5 -fields {fanout slew cap} -digits 1 \
  > $::env(VG_REPORT)
report_checks -path_delay max -group_path_count 5 -format end >> $::env(VG_REPORT)
report_tns >> $::env(VG_REPORT)

set failures 0

proc print_worst {kind clk paths} {
  if {[llength $paths] == 0} {
    puts [format "%-9s %-12s %-4s %9s" $::env(VG_UNIT) $clk $kind "none"]
    return
  }
  # one path per path group (clock, path delay): the worst of them
  set p [lindex $paths 0]
  foreach q $paths {
    if {[get_property $q slack] < [get_property $p slack]} {
      set p $q
    }
  }
  set levels [expr {([llength [get_property $p points]] - 2) / 2}]
  set slack [get_property $p slack]
  puts [format "%-9s %-12s %-4s %9.1f %3d  %s -> %s" $::env(VG_UNIT) $clk $kind $slack \
    $levels [get_full_name [get_property $p startpoint]] \
    [get_full_name [get_property $p endpoint]]]
  if {$slack < 0} {
    incr ::failures
  }
}

puts "unit      clock        kind     slack lvl  start -> end"
foreach clk [all_clocks] {
  set name [get_full_name $clk]
  print_worst all $name [find_timing_paths -path_delay max -to $clk]
  print_worst reg $name [find_timing_paths -path_delay max \
    -from [all_registers -clock $name -clock_pins] \
    -to [all_registers -clock $name -data_pins]]
}

# Clock gates (the RTL's and the register-bank gates of the synthesis flow): their enable
# setup checks (the Liberty cell's clock-gating setup arc at ENA) are among the endpoints
# above; their count and worst slack are printed here.
set icg_ena {}
foreach c [get_cells -hierarchical *] {
  if {[string match ICG* [get_property $c ref_name]]} {
    lappend icg_ena [get_pins -of_objects $c -filter "lib_pin_name == ENA"]
  }
}
set icg_ws none
if {[llength $icg_ena] > 0} {
  foreach p [find_timing_paths -path_delay max -to $icg_ena -group_path_count 1] {
    if {$icg_ws eq "none" || [get_property $p slack] < $icg_ws} {
      set icg_ws [format %.1f [get_property $p slack]]
    }
  }
}
puts "$::env(VG_UNIT) clock gates: [llength $icg_ena], worst enable setup slack (ps): $icg_ws"

# Unconstrained endpoints and the other setup problems, counted from check_setup's report
# ("There are N ..." or "There is 1 ...").
set unconstrained 0
set setup_issues 0
foreach line [split $setup_msgs "\n"] {
  if {[regexp {There (?:are|is) ([0-9]+) (.*)\.} $line -> n what]} {
    if {[string match "unconstrained endpoint*" $what]} {
      incr unconstrained $n
    } else {
      incr setup_issues $n
    }
  }
}
puts "$::env(VG_UNIT) unconstrained endpoints: $unconstrained, other setup issues: $setup_issues"
puts "$::env(VG_UNIT) port bits without an input or output delay: $port_bits"
incr failures [expr {$unconstrained + $setup_issues + $port_bits}]

# Crossings: every path from one clock to another must be under a maximum-delay bound,
# except between the synchronous pairs the constraints list in vg_sync_clocks.
set uncovered 0
set crossings 0
foreach src [all_clocks] {
  foreach dst [all_clocks] {
    set pair [list [get_full_name $src] [get_full_name $dst]]
    if {[lindex $pair 0] eq [lindex $pair 1]} {
      continue
    }
    if {[info exists ::vg_sync_clocks] && ([lsearch $::vg_sync_clocks $pair] >= 0 ||
        [lsearch $::vg_sync_clocks [lreverse $pair]] >= 0)} {
      continue
    }
    foreach p [find_timing_paths -path_delay max -from $src -to $dst \
                 -group_path_count 1000000 -endpoint_path_count 1] {
      incr crossings
      if {![$p is_path_delay]} {
        puts [format "crossing without a bound: %s (%s) -> %s (%s)" \
          [get_full_name [get_property $p startpoint]] [get_full_name $src] \
          [get_full_name [get_property $p endpoint]] [get_full_name $dst]]
        incr uncovered
      }
    }
  }
}
puts "$::env(VG_UNIT) crossing endpoints: $crossings, without a bound: $uncovered"
incr failures $uncovered

if {$failures > 0} {
  puts "Error: $failures timing failures (negative slack, unconstrained, port delay, uncovered)"
  exit 1
}
