# Unit timing constraints of vg_pwr_regs at 25G on ASAP7 (units: picoseconds).
# Ports face the neighbouring units inside vg_mac_top, whose flops are on the same balanced
# clock tree: each port delay counts from the clock at those flops, which the layout flow
# takes as this unit's earliest register clock pin for an input and its latest for an
# output (syn/vg_port_ref.tcl; the ideal edge while the clocks are ideal). The driver or
# receiver outside takes at most 30% of the period (-max); an input changes no earlier
# than that clock (-min 0, no clock-to-Q counted) and an output is captured at it with a
# flip-flop hold of 25 ps (-min -25), so a port hold check fails on the tree's skew or a
# missing hold buffer, not on the insertion delay. Ports are driven by BUFx2 and loaded by
# four of its inputs. Every port has both delays (syn/vg_port_check.tcl fails on one
# without). Resets are synchronized in vg_mac_top and released while the clocks run.
# RX PCS configuration and status cross through vg_sync_bus:
# each crossing path is bounded by the per-cell constraints, as at the top level.
set core_period  2560
set rxpcs_period 2482
create_clock -name clk_core  -period $core_period  [get_ports clk_core_i]
create_clock -name clk_rxpcs -period $rxpcs_period [get_ports clk_rxpcs_i]
# Crossings: bounded as in vg_mac_top, by the same per-cell constraints (syn/vg_common.sdc).
set vg_cdc_period [dict create clk_core $core_period clk_rxpcs $rxpcs_period]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]
# The RX PCS ports are rxpcs_*; every other port but the clocks is in the core domain.
set core_in  {}
set core_out {}
foreach p [all_inputs -no_clocks] {
  if {![string match rxpcs_* [get_full_name $p]] && [get_full_name $p] ne "rst_rxpcs_ni"} {
    lappend core_in $p
  }
}
foreach p [all_outputs] {
  if {![string match rxpcs_* [get_full_name $p]]} {
    lappend core_out $p
  }
}
set_input_delay  -max [expr {0.3 * $core_period}] -clock clk_core $core_in
set_input_delay  -min 0 -clock clk_core $core_in
set_output_delay -max [expr {0.3 * $core_period}] -clock clk_core $core_out
set_output_delay -min -25 -clock clk_core $core_out
set_input_delay  -max [expr {0.3 * $rxpcs_period}] -clock clk_rxpcs [get_ports {rxpcs_*_i}]
set_input_delay  -min 0 -clock clk_rxpcs [get_ports {rxpcs_*_i}]
set_output_delay -max [expr {0.3 * $rxpcs_period}] -clock clk_rxpcs [get_ports {rxpcs_*_o}]
set_output_delay -min -25 -clock clk_rxpcs [get_ports {rxpcs_*_o}]
set_input_delay  0 -clock clk_rxpcs [get_ports rst_rxpcs_ni]
set_false_path -from [get_ports {rst_*ni}]
# Per-cell crossing bounds and the test inputs held at mission mode (syn/vg_common.sdc).
source [file join $::env(VG_SDC_DIR) vg_common.sdc]
vg_dft_mission clk_core
