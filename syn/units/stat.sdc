# Unit timing constraints of vg_stat_top at 25G on ASAP7 (units: picoseconds).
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
set period 2560
create_clock -name clk_core -period $period [get_ports clk_core_i]
set vg_cdc_period [dict create clk_core $period]

# Every port but the clock is in the one domain: all_inputs and all_outputs cover each
# port of the unit.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]
set_input_delay  -max [expr {0.3 * $period}] -clock clk_core [all_inputs -no_clocks]
set_input_delay  -min 0 -clock clk_core [all_inputs -no_clocks]
set_output_delay -max [expr {0.3 * $period}] -clock clk_core [all_outputs]
set_output_delay -min -25 -clock clk_core [all_outputs]
set_false_path -from [get_ports {rst_*ni}]
# Per-cell crossing bounds and the test inputs held at mission mode (syn/vg_common.sdc).
source [file join $::env(VG_SDC_DIR) vg_common.sdc]
vg_dft_mission clk_core
