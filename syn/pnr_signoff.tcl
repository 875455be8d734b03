# Sign-off timing checks of a routed design, run inside the OpenROAD flow's final report
# (POST_FINAL_REPORT_TCL, set in syn/config_sensor_port.mk) with its extracted parasitics
# and corners. Writes vg_signoff.txt in the flow's report folder, one line per corner:
#   corner C recovery_ws R removal_ws M crossings N crossing_ws W crossing_violations V
# and two lines for the constraints of the ports (syn/vg_port_check.tcl, each port listed
# in the log; then the port delays of the loaded SDC that carry no reference pin):
#   ports without_delay B
#   ports unreferenced_delays U
# R and M are the worst recovery and removal slacks (ps) at the asynchronous reset pins;
# N counts the crossing paths (start and end in different clocks) under a maximum-delay
# bound, W is their worst slack and V the number of them with a negative slack.
# B counts the port bits without an input or output delay. U counts the port delay
# commands that syn/vg_port_ref.tcl did not refer to the clock tree after clock tree
# synthesis: such a delay counts from the ideal edge, not from the flops on the other side.
# syn/pnr_check.sh reads the file and fails on a negative R, M or W, on a missing corner,
# on a design with two or more primary clocks whose crossing bounds were lost (N = 0), and
# on a port without a delay (B > 0), on a port delay left at the ideal edge (U > 0) or on
# a missing ports line.
set sta_recovery_removal_checks_enabled 1
set out [open $::env(REPORTS_DIR)/vg_signoff.txt w]

# worst slack of the paths, "none" when there is none
proc vg_worst {paths} {
  set ws none
  foreach p $paths {
    set s [get_property $p slack]
    if {$ws eq "none" || $s < $ws} {
      set ws $s
    }
  }
  return $ws
}

set async_pins [all_registers -async_pins]
set primary 0
foreach clk [all_clocks] {
  if {![get_property $clk is_generated]} {
    incr primary
  }
}
# Corners: the flow's (CORNERS); without them no line is written and the check fails.
set corner_names {}
if {[info exists ::env(CORNERS)] && $::env(CORNERS) ne ""} {
  set corner_names $::env(CORNERS)
}
foreach cname $corner_names {
  set rec none
  set rem none
  if {[llength $async_pins] > 0} {
    set rec [vg_worst [find_timing_paths -path_delay max -scenes $cname -to $async_pins \
      -group_path_count 1 -endpoint_path_count 1]]
    set rem [vg_worst [find_timing_paths -path_delay min -scenes $cname -to $async_pins \
      -group_path_count 1 -endpoint_path_count 1]]
  }
  set n 0
  set viol 0
  set ws none
  foreach src [all_clocks] {
    foreach dst [all_clocks] {
      if {[get_full_name $src] eq [get_full_name $dst]} {
        continue
      }
      foreach p [find_timing_paths -path_delay max -scenes $cname -from $src -to $dst \
                   -group_path_count 1000000 -endpoint_path_count 1] {
        if {![$p is_path_delay]} {
          continue
        }
        incr n
        set s [get_property $p slack]
        if {$ws eq "none" || $s < $ws} {
          set ws $s
        }
        if {$s < 0} {
          incr viol
          puts "crossing bound violated ($cname): [get_full_name [get_property $p startpoint]]\
            -> [get_full_name [get_property $p endpoint]], slack $s"
        }
      }
    }
  }
  puts $out "corner $cname recovery_ws $rec removal_ws $rem crossings $n crossing_ws $ws\
    crossing_violations $viol primary_clocks $primary"
}
source [file join $::env(VG_SDC_DIR) vg_port_check.tcl]
puts $out "ports without_delay [vg_port_check]"
# The SDC of this step as the flow wrote it (one command per port), read for the
# reference pins.
set unref 0
set fh [open $::env(RESULTS_DIR)/6_1_fill.sdc r]
while {[gets $fh line] >= 0} {
  if {[regexp {^\s*set_(input|output)_delay\s} $line] &&
      [string first "-reference_pin" $line] < 0} {
    incr unref
  }
}
close $fh
puts $out "ports unreferenced_delays $unref"
close $out
report_checks -path_delay max -to $async_pins -format end \
  > $::env(REPORTS_DIR)/vg_recovery.rpt
