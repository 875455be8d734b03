# Unit timing constraints of vg_txq_top at 25G on ASAP7 (units: picoseconds).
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
# The host and core domains meet only in the asynchronous FIFO:
# each crossing path is bounded by the per-cell constraints, as at the top level.
set host_period 4000
set core_period 2560
create_clock -name clk_host -period $host_period [get_ports clk_host_i]
create_clock -name clk_core -period $core_period [get_ports clk_core_i]
# Crossings: bounded as in vg_mac_top, by the same per-cell constraints (syn/vg_common.sdc).
set vg_cdc_period [dict create clk_host $host_period clk_core $core_period]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]
# sts_host_busy_o is a host-domain flop output; the other status ports are core domain.
# qsc_stop_i (core) enters a synchronizer into the host domain, a bounded crossing.
set host_in  [get_ports {s_axis_*_i}]
set host_out [get_ports {s_axis_*_o sts_host_busy_o}]
set core_in  [get_ports {cfg_*_i deq_*_i tx_*_i ts_disc_ready_i qsc_*_i}]
set core_out [get_ports {q_*_o deq_*_o tx_*_o sts_free_cells_o sts_q_*_o sts_class_room_o \
  sts_qsc_stopped_o sts_idle_o evt_*_o ts_disc_*_o stat_txq_*_o}]
set_input_delay  -max [expr {0.3 * $host_period}] -clock clk_host $host_in
set_input_delay  -min 0 -clock clk_host $host_in
set_output_delay -max [expr {0.3 * $host_period}] -clock clk_host $host_out
set_output_delay -min -25 -clock clk_host $host_out
set_input_delay  -max [expr {0.3 * $core_period}] -clock clk_core $core_in
set_input_delay  -min 0 -clock clk_core $core_in
set_output_delay -max [expr {0.3 * $core_period}] -clock clk_core $core_out
set_output_delay -min -25 -clock clk_core $core_out
set_input_delay  0 -clock clk_host [get_ports rst_host_ni]
set_input_delay  0 -clock clk_core [get_ports rst_core_ni]
set_false_path -from [get_ports {rst_*ni}]
# Per-cell crossing bounds and the test inputs held at mission mode (syn/vg_common.sdc).
source [file join $::env(VG_SDC_DIR) vg_common.sdc]
vg_dft_mission clk_host
