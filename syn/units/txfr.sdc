# Unit timing constraints of vg_txfr_top at 25G on ASAP7 (units: picoseconds).
# Ports face the neighbouring units inside vg_mac_top: the driver or receiver outside takes
# at most 30% of the period (-max) and at least nothing (-min 0: a flop at the port), so
# that the ports' hold checks count the unit's clock insertion delay; ports are driven by
# BUFx2 and loaded by four of its inputs. Every port has both delays (syn/vg_port_check.tcl
# fails on one without). Resets are synchronized in vg_mac_top and released while the
# clocks run.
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
set_output_delay -min 0 -clock clk_core [all_outputs]
set_false_path -from [get_ports {rst_*ni}]
# Per-cell crossing bounds and the test inputs held at mission mode (syn/vg_common.sdc).
source [file join $::env(VG_SDC_DIR) vg_common.sdc]
vg_dft_mission clk_core
