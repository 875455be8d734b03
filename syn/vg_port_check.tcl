# Port delay check, sourced by syn/sta.tcl (synthesis) and syn/pnr_signoff.tcl (layout
# sign-off). Every input port other than a clock must have an input delay and every output
# port an output delay: a port without one is not timed at all, and a port that no delay
# covers is a constraint missing, not a path that passes. The reset and test inputs carry
# a delay of 0 like every other port (they are then false paths or held by case analysis,
# each with its reason in the SDC), so only clock ports are exempt.
# vg_port_check: prints each port (a bus once) without its delay and returns the number
# of port bits without one.
proc vg_port_check {} {
  with_output_to_variable msgs {
    check_setup -verbose -no_input_delay -no_output_delay
  }
  set kind ""
  set bits 0
  set listed {}
  foreach line [split $msgs "\n"] {
    if {[regexp {input ports? missing set_input_delay} $line]} {
      set kind "input without an input delay"
    } elseif {[regexp {output ports? missing set_output_delay} $line]} {
      set kind "output without an output delay"
    } elseif {[regexp {^\s+(\S+)$} $line -> name] && $kind ne ""} {
      incr bits
      regsub {\[[0-9]+\]$} $name {} port
      if {[lsearch -exact $listed "$kind $port"] < 0} {
        lappend listed "$kind $port"
        puts "port $kind: $port"
      }
    } else {
      set kind ""
    }
  }
  return $bits
}
