# Timing constraints of vg_mac_top at the 25G clock set on ASAP7 (units: picoseconds,
# femtofarads). The four input clocks come from independent sources as seen by timing: the
# TX PMA clock is frequency-locked to the core clock, but the crossing between them is an
# asynchronous FIFO. Every crossing goes through a common cell; the shared constraints
# (syn/vg_common.sdc, with one snippet per cell in syn/cells/) bound each crossing path
# (gray-coded pointer, synchronizer input or handshake-qualified bus) by a data-path-only
# maximum delay of the smaller of the two clock periods. The domains are not declared
# asynchronous, so a crossing path that no snippet covers is timed as an ordinary path and
# listed by syn/sta.tcl as a failure.
set host_period  4000
set core_period  2560
set pma_period   2482

create_clock -name clk_host  -period $host_period  [get_ports clk_host_i]
create_clock -name clk_core  -period $core_period  [get_ports clk_core_i]
create_clock -name clk_txpma -period $pma_period   [get_ports clk_txpma_i]
create_clock -name clk_rxpma -period $pma_period   [get_ports clk_rxpma_i]

# RX PCS clock: the output of the glitch-free multiplexer u_clk_mux_rxpcs, the RX PMA clock
# through its gate 0 or, in near-end loopback, the TX PMA clock through its gate 1. Each
# gated branch is its own generated clock; the two are never on the output together
# (physically exclusive). The loopback branch is synchronous to clk_txpma (the TX PMA data
# path into the RX PCS gearbox in loopback), the normal branch to clk_rxpma.
create_generated_clock -name clk_rxpcs_rx -source [get_ports clk_rxpma_i] -divide_by 1 \
  [get_pins -hierarchical {*u_clk_mux_rxpcs*u_gate0*u_icg/GCLK}]
create_generated_clock -name clk_rxpcs_lb -source [get_ports clk_txpma_i] -divide_by 1 \
  [get_pins -hierarchical {*u_clk_mux_rxpcs*u_gate1*u_icg/GCLK}]
set_clock_groups -physically_exclusive -group {clk_rxpcs_rx} -group {clk_rxpcs_lb}
# The loopback data multiplexer (vg_pwr_lpbk) passes the TX PMA data to the RX PCS gearbox
# only while the RX PCS runs on the loopback branch, and the RX PMA data only on the normal
# branch: the other two pairings are not functional paths. No synchronizer crosses between
# them (the multiplexer's own synchronizers run on the ungated PMA clocks).
set_false_path -from [get_clocks clk_txpma] -to [get_clocks clk_rxpcs_rx]
set_false_path -from [get_clocks clk_rxpma] -to [get_clocks clk_rxpcs_lb]
# Synchronous pairs (a generated clock and its master): paths between them are not
# crossings (syn/sta.tcl reads this list).
set vg_sync_clocks {{clk_rxpma clk_rxpcs_rx} {clk_txpma clk_rxpcs_lb}}
# Capture periods of the crossing bounds (a generated clock's period is known to the timer
# only after propagation).
set vg_cdc_period [dict create clk_host $host_period clk_core $core_period \
  clk_txpma $pma_period clk_rxpma $pma_period clk_rxpcs_rx $pma_period \
  clk_rxpcs_lb $pma_period]

# Uncertainty: jitter and skew before clock-tree synthesis, about 2 % of each period for
# setup; a fixed margin for hold.
set_clock_uncertainty -setup 50 [get_clocks {clk_core clk_txpma clk_rxpma clk_rxpcs_*}]
set_clock_uncertainty -setup 80 [get_clocks clk_host]
set_clock_uncertainty -hold  20 [all_clocks]

# Ports: driven by a BUFx2, loaded by four BUFx2 inputs. The flops on the other side (the
# SoC's, the PMA interface's) are clocked from the same sources through a tree balanced
# with the block's: each port delay counts from the clock at those flops, which the layout
# flow takes as the block's earliest register clock pin for an input and its latest for an
# output (syn/vg_port_ref.tcl; the ideal edge while the clocks are ideal). The logic
# outside takes at most half of the period (-max); an input changes no earlier than that
# clock (-min 0, no clock-to-Q counted) and an output is captured at it with a flip-flop
# hold of 25 ps (-min -25), so a port hold check fails on the tree's skew, not on the
# insertion delay. An SoC whose tree is not balanced with the block's replaces the -min
# figures by its own. Every port has both delays (syn/vg_port_check.tcl).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]
set host_in   [get_ports {s_axis_tx_*_i m_axis_rx_tready_i m_axis_ts_tready_i apb_*_i pwr_*_i}]
set rxpma_in  [get_ports {rx_pma_data_i rx_pma_signal_ok_i}]
set host_out  [get_ports {s_axis_tx_*_o m_axis_rx_*_o m_axis_ts_*_o apb_*_o irq_o pwr_*_o}]
set_input_delay  -max [expr {0.5 * $host_period}] -clock clk_host $host_in
set_input_delay  -min 0 -clock clk_host $host_in
set_input_delay  -max [expr {0.5 * $pma_period}] -clock clk_rxpma $rxpma_in
set_input_delay  -min 0 -clock clk_rxpma $rxpma_in
set_output_delay -max [expr {0.5 * $host_period}] -clock clk_host $host_out
set_output_delay -min -25 -clock clk_host $host_out
set_output_delay -max [expr {0.5 * $pma_period}] -clock clk_txpma [get_ports tx_pma_data_o]
set_output_delay -min -25 -clock clk_txpma [get_ports tx_pma_data_o]
set_output_delay -max [expr {0.5 * $core_period}] -clock clk_core [get_ports ptp_pps_o]
set_output_delay -min -25 -clock clk_core [get_ports ptp_pps_o]

# Test inputs dft_test_en_i and scan_en_i: static, 0 in mission mode, the mode these
# constraints time (syn/vg_common.sdc, vg_dft_mission, at the end). They reach the clock
# gates' SE pins (the RTL gates and the register-bank gates of the synthesis flow), among
# them the RX PCS clock multiplexer's gate enable path (en1 = on1_q & ~test_en_i) and the
# test pin of its gate 0, which would otherwise be clock-gating checks against a port of
# another clock, and the reset synchronizers' test-mode bypass.

# Resets: every reset input is synchronized by a vg_rst_sync inside the block (recovery
# and removal are timed after reset buffering: syn/pnr_check.sh fails on a negative slack
# of either). They carry a delay so that every port is constrained, and are false paths.
set_input_delay 0 -clock clk_host  [get_ports rst_host_ni]
set_input_delay 0 -clock clk_core  [get_ports rst_core_ni]
set_input_delay 0 -clock clk_txpma [get_ports rst_txpma_ni]
set_input_delay 0 -clock clk_rxpma [get_ports rst_rxpma_ni]
set_false_path -from [get_ports {rst_*_ni}]
# The RX PCS reset synchronizer u_rst_sync_rxpcs (RX PCS clock) takes at its asynchronous
# reset pins the receive-path request with the loopback hold of vg_pwr_lpbk, a core-clock
# flop output: a path from the core clock to the reset pins of an RX PCS flop, which
# recovery and removal would time against a clock of another period with no phase
# relation. The synchronizer makes the release safe whatever its timing (the hold flop is
# free of glitches, assertion acts at once, the release passes its two flops), so the path
# is false. Its only core-clock start point is that flop: every other term is a reset input.
set rxpcs_rst_pins {}
foreach p [all_registers -async_pins] {
  if {[string match {*u_rst_sync_rxpcs[./]*} [get_full_name $p]]} {
    lappend rxpcs_rst_pins $p
  }
}
if {[llength $rxpcs_rst_pins] == 0} {
  error "vg_mac_top.sdc: no reset pin of u_rst_sync_rxpcs found"
}
set_false_path -from [get_clocks clk_core] -to $rxpcs_rst_pins

# The capture strobe is asynchronous; its one load is the first flop of its vg_sync_bit in
# the time-stamp unit (vg_tsu_cap, core domain). With an input delay of 0 (minimum and
# maximum) the path to that flop is timed as one core period, the bound every synchronizer
# input gets.
set_input_delay 0 -clock clk_core [get_ports ptp_capture_i]

# ---- clock-domain crossings through the common cells, and the test inputs ----
source [file join $::env(VG_SDC_DIR) vg_common.sdc]
vg_dft_mission clk_host
