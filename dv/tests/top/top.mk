# Top-level tests of vg_mac_top: one Verilator build per shipped configuration
# ($(BUILD)/<cfg>_tb/), shared by that configuration's tests through +test=<name>. Each
# build has the whole design of the configuration's file list, every bound checker under
# dv/assert, the class-based environment (dv/tb, dv/model, dv/agents, dv/sb, dv/cov), the
# tests (dv/tests/top) and zlib through DPI-C. Each test runs on its own fixed seed from
# random initial state; clock plans by plusargs (+rate25g: 390.625/402.83 MHz, else
# 156.25/161.13 MHz; +far: far-end transmitter at its own RX clock, +ppm=<offset>).
TOP_TB_INC  := +incdir+dv/tb +incdir+dv/model +incdir+dv/agents +incdir+dv/sb +incdir+dv/cov \
               +incdir+dv/tests/top
TOP_TB_SRCS := dv/cov/vg_cov_if.sv dv/tb/vg_ctl_if.sv dv/tb/vg_axis_tx_if.sv dv/tb/vg_axis_rx_if.sv \
               dv/tb/vg_apb_if.sv dv/tb/vg_pma_if.sv dv/tb/vg_tb_pkg.sv \
               dv/tests/top/vg_top_tests_pkg.sv dv/tb/vg_tb_top.sv
TOP_TB_SRCS := dv/tests/top/vg_test_mm_probe_pkg.sv $(TOP_TB_SRCS) dv/tests/top/vg_test_mm_probe.sv
TOP_TB_DPI  := dv/dpi/vg_zlib_dpi.c
TOP_ASSERT  ?= $(sort $(wildcard dv/assert/*/*.sv))
TOP_DEPS     = $(shell find rtl dv/tb dv/model dv/agents dv/sb dv/cov dv/dpi dv/tests/top \
                 dv/assert -type f 2>/dev/null)
# A test may replace the configuration's file list (fault-injection runs on a copy).
TOP_FLIST   ?=

# top_build(cfg, file list, output dir)
top_build = mkdir -p $(3) && $(VERILATOR) $(VL_SIM_FLAGS) --coverage-user -f $(2) \
            $(TOP_ASSERT) $(TOP_TB_INC) $(TOP_TB_SRCS) $(TOP_TB_DPI) -LDFLAGS -lz \
            --top-module vg_tb_top --timescale 1ps/1fs -Wno-TIMESCALEMOD \
            --Mdir $(3) -o Vvg_tb_top > $(3)/build.log 2>&1 || \
            { tail -n 30 $(3)/build.log; false; }

$(BUILD)/gateway_tb/Vvg_tb_top: $(TOP_DEPS)
	@echo "verilator build: top-level testbench, gateway"
	@$(call top_build,gateway,$(or $(TOP_FLIST),rtl/gateway.f),$(BUILD)/gateway_tb)

$(BUILD)/sensor_port_tb/Vvg_tb_top: $(TOP_DEPS)
	@echo "verilator build: top-level testbench, sensor_port"
	@$(call top_build,sensor_port,$(or $(TOP_FLIST),rtl/sensor_port.f),$(BUILD)/sensor_port_tb)

# top_run(test, cfg, seed, plusargs)
top_run = mkdir -p $(BUILD)/$(1) && $(BUILD)/$(2)_tb/Vvg_tb_top $(VL_RUN_FLAGS) \
          +verilator+seed+$(3) +test=$(1) $(4) \
          +verilator+coverage+file+$(BUILD)/$(1)/coverage.dat

# name | configuration | seed | plusargs (several joined by ~)
TOP_TESTS_GW := \
  top_gw10_loopback:gateway:101: \
  top_gw25_loopback:gateway:102:+rate25g \
  top_gw10_pcs_loopback:gateway:103: \
  top_gw10_scapy:gateway:104: \
  top_gw10_random:gateway:105: \
  top_gw10_lock:gateway:106: \
  top_gw10_ber:gateway:107: \
  top_gw10_reset:gateway:108: \
  top_gw10_ppm:gateway:109:+far \
  top_gw10_ppm_os:gateway:113:+far \
  top_gw10_rx_os:gateway:114:+far \
  top_gw25_throughput:gateway:110:+rate25g \
  top_gw10_regs:gateway:111: \
  top_gw10_taildrop:gateway:112: \
  top_gw10_pmap:gateway:115: \
  top_gw10_prio:gateway:116: \
  top_gw10_tas:gateway:117: \
  top_gw25_cbs:gateway:118:+rate25g
TOP_TESTS_SP := \
  top_sp10_loopback:sensor_port:201: \
  top_sp10_scapy:sensor_port:202: \
  top_sp10_random:sensor_port:203: \
  top_sp10_regs:sensor_port:204: \
  top_sp10_throughput:sensor_port:205: \
  top_sp10_tas:sensor_port:206: \
  top_sp10_cbs:sensor_port:207:
# time-stamp unit: PTP clock, PPS and periodic output, capture, TX two-step completions
TOP_TESTS_GW += \
  top_gw10_ptp_time:gateway:120: \
  top_gw25_ptp_time:gateway:121:+rate25g \
  top_gw10_ptp_trim:gateway:122: \
  top_gw25_ptp_trim:gateway:123:+rate25g \
  top_gw10_ptp_pps:gateway:124: \
  top_gw25_ptp_pps:gateway:125:+rate25g \
  top_gw10_ptp_capture:gateway:136: \
  top_gw25_ptp_capture:gateway:127:+rate25g \
  top_gw10_ptp_txts:gateway:128: \
  top_gw25_ptp_txts:gateway:129:+rate25g \
  top_gw10_ptp_clkoff:gateway:140: \
  top_gw25_ptp_clkoff:gateway:131:+rate25g
TOP_TESTS_SP += \
  top_sp10_ptp_time:sensor_port:210: \
  top_sp10_ptp_trim:sensor_port:211: \
  top_sp10_ptp_pps:sensor_port:212: \
  top_sp10_ptp_capture:sensor_port:213: \
  top_sp10_ptp_txts:sensor_port:214:
# timestamp accuracy sweep (TX and RX, far end at +-100 ppm)
TOP_TESTS_GW += \
  top_gw10_ts_sweep:gateway:150:+far \
  top_gw25_ts_sweep:gateway:151:+far~+rate25g
TOP_TESTS_SP += \
  top_sp10_ts_sweep:sensor_port:216:+far
# one-step Sync (Scapy PTP set, SerDes loopback)
TOP_TESTS_GW += \
  top_gw10_ptp_onestep:gateway:152: \
  top_gw25_ptp_onestep:gateway:154:+rate25g
TOP_TESTS_SP += \
  top_sp10_ptp_onestep:sensor_port:217:
# error completions (link-fault drop in the framer; the queue manager's discards)
TOP_TESTS_GW += \
  top_gw10_ptp_errcpl:gateway:155: \
  top_gw10_ptp_errcpl_q:gateway:156:
TOP_TESTS_SP += \
  top_sp10_ptp_errcpl:sensor_port:218: \
  top_sp10_ptp_errcpl_q:sensor_port:219:

TOP_TESTS  := $(TOP_TESTS_GW) $(TOP_TESTS_SP)
TOP_NAMES  := $(foreach t,$(TOP_TESTS),$(word 1,$(subst :, ,$(t))))
TEST_NAMES += $(TOP_NAMES)
# MAC merge (preemption) tests; plusargs joined by ~ (name | configuration | seed | plusargs)
TOP_TESTS_MM := \
  top_gw10_mm_loopback:gateway:314: \
  top_gw25_mm_loopback:gateway:302:+rate25g \
  top_sp10_mm_loopback:sensor_port:303: \
  top_gw10_mm_verify_fail:gateway:304:+far \
  top_gw25_mm_verify_fail:gateway:312:+far~+rate25g \
  top_sp10_mm_verify_fail:sensor_port:313:+far \
  top_gw10_mm_verify_ok:gateway:305:+far \
  top_gw10_mm_rx_errors:gateway:306:+far \
  top_gw10_mm_lock:gateway:307:+far \
  top_gw10_preempt_points:gateway:308:+far \
  top_gw25_preempt_points:gateway:309:+far~+rate25g \
  top_gw10_preempt_hold:gateway:310:+far \
  top_gw25_express_start:gateway:311:+far~+rate25g
TEST_NAMES += $(foreach t,$(TOP_TESTS_MM),$(word 1,$(subst :, ,$(t))))
top_field = $(word $(2),$(subst :, ,$(1)))
define top_test_rule
.PHONY: test-$(call top_field,$(1),1)
test-$(call top_field,$(1),1): $(BUILD)/$(call top_field,$(1),2)_tb/Vvg_tb_top
	$$(call run_test,$(call top_field,$(1),1),$$(call top_run,$(call top_field,$(1),1),$(call \
	  top_field,$(1),2),$(call top_field,$(1),3),$(subst ~, ,$(call top_field,$(1),4))))
endef
$(foreach t,$(TOP_TESTS),$(eval $(call top_test_rule,$(t))))
$(foreach t,$(TOP_TESTS_MM),$(eval $(call top_test_rule,$(t))))

.PHONY: top-build
top-build: $(BUILD)/gateway_tb/Vvg_tb_top $(BUILD)/sensor_port_tb/Vvg_tb_top

# sim: the gateway configuration at 25G clocks in SerDes loopback, TX and RX at once,
# back-to-back frames of 64..9216 octets; prints the measured throughput.
sim: $(BUILD)/gateway_tb/Vvg_tb_top
	@mkdir -p $(BUILD)/logs
	@$(call top_run,top_gw25_throughput,gateway,110,+rate25g) > $(BUILD)/logs/sim.log 2>&1; \
	  rc=$$?; sed -n '/measured throughput/,$$p' $(BUILD)/logs/sim.log | \
	  grep -E "THROUGHPUT|measured|^PASS|^FAIL"; exit $$rc

# top-coverage: merges the covergroup data of the top-level tests that ran and writes the
# annotated covergroup sources (bins hit and missed) to $(BUILD)/top_coverage/.
.PHONY: top-coverage
top-coverage:
	@ls $(BUILD)/top_*/coverage.dat > /dev/null
	@verilator_coverage --write $(BUILD)/top_coverage.dat $(wildcard $(BUILD)/top_*/coverage.dat)
	@verilator_coverage --annotate-min 1 --annotate $(BUILD)/top_coverage $(BUILD)/top_coverage.dat

# Hierarchical probes of the design (dv/tests/top/vg_probe_if.sv).
TOP_TB_SRCS := dv/tests/top/vg_probe_if.sv $(TOP_TB_SRCS)

# Cut-through latency and underrun, per-class admission (name | configuration | seed |
# plusargs).
TOP_TESTS_CT := \
  top_gw25_ct_latency:gateway:120:+rate25g \
  top_gw10_ct_latency:gateway:121: \
  top_sp10_ct_latency:sensor_port:206: \
  top_gw25_ct_underrun:gateway:122:+rate25g \
  top_gw10_ct_underrun:gateway:123: \
  top_sp10_ct_underrun:sensor_port:207: \
  top_gw25_admit:gateway:124:+rate25g \
  top_gw10_admit:gateway:125: \
  top_sp10_admit:sensor_port:218:
TEST_NAMES += $(foreach t,$(TOP_TESTS_CT),$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TESTS_CT),$(eval $(call top_test_rule,$(t))))

# Scheduled traffic: random lists through the running schedule with the frame-window
# checker (name | configuration | seed | plusargs).
TOP_TESTS_TAS := \
  top_gw10_tas_window:gateway:140: \
  top_sp10_tas_window:sensor_port:240: \
  top_gw25_tas_window:gateway:141:+rate25g \
  top_gw10_tas_hold:gateway:142:+far \
  top_gw25_tas_hold:gateway:143:+far~+rate25g \
  top_gw10_tas_full:gateway:144: \
  top_gw25_tas_full:gateway:145:+rate25g
TEST_NAMES += $(foreach t,$(TOP_TESTS_TAS),$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TESTS_TAS),$(eval $(call top_test_rule,$(t))))

# Throughput with mixed frame sizes, back-to-back cut-through throughput, host stalls on
# either side of the cut-through writer's close, and traffic with TX and RX reserves set
# (name | configuration | seed | plusargs).
TOP_TESTS_BUF := \
  top_gw25_mixed_throughput:gateway:136:+rate25g \
  top_gw25_ct_throughput:gateway:132:+rate25g \
  top_sp10_ct_throughput:sensor_port:220: \
  top_gw10_ct_close:gateway:133: \
  top_sp10_ct_close:sensor_port:221: \
  top_gw10_reserve:gateway:134: \
  top_sp10_reserve:sensor_port:222:
TEST_NAMES += $(foreach t,$(TOP_TESTS_BUF),$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TESTS_BUF),$(eval $(call top_test_rule,$(t))))

# Power and control: idle-to-gated time per unit and quiesce request to accept (name |
# configuration | seed | plusargs)
TOP_TESTS_PWR := \
  top_gw25_idle_gate:gateway:501:+rate25g \
  top_gw25_quiesce_time:gateway:502:+far~+rate25g \
  top_sp10_idle_gate:sensor_port:503:
TEST_NAMES += $(foreach t,$(TOP_TESTS_PWR),$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TESTS_PWR),$(eval $(call top_test_rule,$(t))))

# activity: switching activity of the design in an active and an idle window of
# top_gw25_idle_gate (gateway, 25G clocks, PWR_CTRL.GATE_EN), from a VCD that a traced build
# writes in the two windows only; dv/tests/top/vg_activity.py prints the value changes per
# core cycle of each unit. The dump stays in $(BUILD)/activity.
ACT_DIR := $(BUILD)/gateway_trace_tb
$(ACT_DIR)/Vvg_tb_top: $(TOP_DEPS)
	@echo "verilator build: top-level testbench with tracing, gateway"
	@mkdir -p $(ACT_DIR) && $(VERILATOR) $(VL_SIM_FLAGS) --trace --trace-underscore \
	  +define+VG_TRACE -f rtl/gateway.f $(TOP_ASSERT) $(TOP_TB_INC) $(TOP_TB_SRCS) \
	  $(TOP_TB_DPI) -LDFLAGS -lz --top-module vg_tb_top --timescale 1ps/1fs \
	  -Wno-TIMESCALEMOD --Mdir $(ACT_DIR) -o Vvg_tb_top > $(ACT_DIR)/build.log 2>&1 || \
	  { tail -n 30 $(ACT_DIR)/build.log; false; }

.PHONY: activity
activity: $(ACT_DIR)/Vvg_tb_top
	@mkdir -p $(BUILD)/activity
	@$(ACT_DIR)/Vvg_tb_top $(VL_RUN_FLAGS) +verilator+seed+501 +test=top_gw25_idle_gate \
	  +rate25g +activity +vcd=$(BUILD)/activity/idle_gate.vcd > $(BUILD)/activity/run.log 2>&1
	@grep -q "^PASS top_gw25_idle_gate" $(BUILD)/activity/run.log || \
	  { tail -n 5 $(BUILD)/activity/run.log; false; }
	python3 dv/tests/top/vg_activity.py $(BUILD)/activity/run.log \
	  $(BUILD)/activity/idle_gate.vcd

# Reset of one domain alone under traffic (name | configuration | seed | plusargs).
TOP_TESTS_RST := \
  top_gw10_reset_host:gateway:141: \
  top_gw10_reset_core:gateway:142: \
  top_gw10_reset_txpma:gateway:143: \
  top_gw10_reset_rxpma:gateway:144: \
  top_gw10_rx_clk_stop:gateway:146:+far \
  top_sp10_reset_txpma:sensor_port:221: \
  top_sp10_reset_rxpma:sensor_port:222:
TEST_NAMES += $(foreach t,$(TOP_TESTS_RST),$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TESTS_RST),$(eval $(call top_test_rule,$(t))))

# Driver accessor test: the C driver and its DPI-C bridge are compiled into the testbench
# (the driver thread waits on POSIX threads), name | configuration | seed | plusargs.
TOP_TB_DPI += dv/dpi/vg_drv_dpi.c sw/vg_mac_drv.c -CFLAGS -I$(CURDIR)/sw -LDFLAGS -pthread
$(BUILD)/gateway_tb/Vvg_tb_top $(BUILD)/sensor_port_tb/Vvg_tb_top: sw/vg_mac_drv.c sw/vg_mac_drv.h \
  sw/vg_regs.h
TOP_TESTS_DRV := \
  top_gw10_drv:gateway:145: \
  top_sp10_drv:sensor_port:223:
TEST_NAMES += $(foreach t,$(TOP_TESTS_DRV),$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TESTS_DRV),$(eval $(call top_test_rule,$(t))))

# Flow control, statistics and power (name | configuration | seed | plusargs).
TOP_TESTS_FSP := \
  top_gw10_fc_rx_pause:gateway:401:+far \
  top_gw25_fc_rx_pause:gateway:402:+far~+rate25g \
  top_gw10_fc_rx_pfc:gateway:403:+far \
  top_gw25_fc_rx_pfc:gateway:404:+far~+rate25g \
  top_sp10_fc_rx_pfc:sensor_port:405:+far \
  top_gw10_fc_rx_ignore:gateway:406:+far \
  top_gw10_fc_tx_xoff:gateway:407:+far \
  top_gw25_fc_tx_xoff:gateway:408:+far~+rate25g \
  top_gw25_stat_rate:gateway:409:+rate25g \
  top_gw10_stat_rate:gateway:410: \
  top_sp10_stat_rate:sensor_port:411: \
  top_gw10_stat_snapshot:gateway:412: \
  top_gw25_stat_snapshot:gateway:413:+rate25g \
  top_gw10_rx_errors:gateway:414:+far \
  top_gw25_rx_errors:gateway:435:+far~+rate25g \
  top_gw10_len_check:gateway:416:+far \
  top_gw10_pwr_quiesce_pfc:gateway:417:+far \
  top_gw10_pwr_quiesce_traffic:gateway:418: \
  top_gw25_pwr_quiesce_traffic:gateway:419:+rate25g \
  top_sp10_pwr_quiesce_traffic:sensor_port:420: \
  top_gw10_pwr_quiesce_wake:gateway:421:+far \
  top_gw10_pwr_gate_wake:gateway:422:+far \
  top_gw25_pwr_gate_wake:gateway:423:+far~+rate25g
TEST_NAMES += $(foreach t,$(TOP_TESTS_FSP),$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TESTS_FSP),$(eval $(call top_test_rule,$(t))))

# Completions held to the frame end: cut-through frames ending in error on the line (code
# 2) and preempted frames whose continuation is lost on a link fault (code 5), in
# frame-end order with preemption (name | configuration | seed | plusargs).
TOP_TESTS_TSERR := \
  top_gw10_ptp_errcpl_ct:gateway:160: \
  top_gw25_ptp_errcpl_ct:gateway:161:+rate25g \
  top_sp10_ptp_errcpl_ct:sensor_port:230: \
  top_gw10_ptp_errcpl_mm:gateway:162: \
  top_gw25_ptp_errcpl_mm:gateway:164:+rate25g \
  top_sp10_ptp_errcpl_mm:sensor_port:231:
TEST_NAMES += $(foreach t,$(TOP_TESTS_TSERR),$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TESTS_TSERR),$(eval $(call top_test_rule,$(t))))

# Gating with a running schedule: idle-to-gated per unit, gate-state change times with and
# without gating, PWR_STATUS.GATED read while gated, traffic with the frame-window check, a
# PTP time step and a quiesce request with the schedule running (name | configuration |
# seed | plusargs; +long: more traffic rounds with back-pressure).
TOP_TESTS_TAS_GATE := \
  top_gw25_tas_gate:gateway:514:+rate25g \
  top_sp10_tas_gate:sensor_port:505: \
  top_gw25_tas_gate_long:gateway:506:+rate25g~+long
TEST_NAMES += $(foreach t,$(TOP_TESTS_TAS_GATE),$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TESTS_TAS_GATE),$(eval $(call top_test_rule,$(t))))

# Tests written for mutants that the suite missed (dv/mutants/mutants.tsv): RX quota below
# one frame's cells, an RX reserve held against a class that overfills the buffer.
TOP_TESTS_MUT := \
  top_sp10_rx_quota_frame:sensor_port:602: \
  top_sp10_rx_reserve_hold:sensor_port:604:
TEST_NAMES += $(foreach t,$(TOP_TESTS_MUT),$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TESTS_MUT),$(eval $(call top_test_rule,$(t))))

# Receive path, time-stamp unit and register races: partial PSTRB writes on every multi-byte
# field, W1C clears racing with interrupt events, RFC 2819 oversize and jabber, PAUSE and PFC
# through the partner's pMAC, a PCS reset under the statistics, timestamps against the derived bounds, quiesce
# races with a register write and RX activity, a reassembly that never completes with gating
# and a quiesce (name | configuration | seed |
# plusargs).
TOP_TESTS_RXTS := \
  top_gw10_regs_pstrb:gateway:701: \
  top_sp10_regs_pstrb:sensor_port:702: \
  top_gw10_irq_w1c:gateway:703: \
  top_gw25_irq_w1c:gateway:704:+rate25g \
  top_sp10_irq_w1c:sensor_port:705: \
  top_gw10_rx_rmon_len:gateway:706:+far \
  top_gw25_rx_rmon_len:gateway:707:+far~+rate25g \
  top_sp10_rx_rmon_len:sensor_port:708:+far \
  top_gw10_fc_pmac:gateway:709:+far \
  top_gw25_fc_pmac:gateway:710:+far~+rate25g \
  top_sp10_fc_pmac:sensor_port:711:+far \
  top_gw10_pcs_reset_stat:gateway:712: \
  top_gw25_pcs_reset_stat:gateway:713:+rate25g \
  top_sp10_pcs_reset_stat:sensor_port:714: \
  top_gw10_ts_tight:gateway:715:+far \
  top_gw25_ts_tight:gateway:716:+far~+rate25g \
  top_sp10_ts_tight:sensor_port:717:+far \
  top_gw10_pwr_qsc_race:gateway:718:+far \
  top_gw25_pwr_qsc_race:gateway:719:+far~+rate25g \
  top_sp10_pwr_qsc_race:sensor_port:720:+far \
  top_gw10_mm_reasm_qsc:gateway:721:+far \
  top_gw25_mm_reasm_qsc:gateway:722:+far~+rate25g \
  top_sp10_mm_reasm_qsc:sensor_port:723:+far
TEST_NAMES += $(foreach t,$(TOP_TESTS_RXTS),$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TESTS_RXTS),$(eval $(call top_test_rule,$(t))))

# Code coverage (make COVERAGE=1): each top-level test writes its line, branch and
# covergroup data to $(BUILD)/coverage/<name>.dat, the last coverage-file argument winning.
ifeq ($(COVERAGE),1)
top_run += +verilator+coverage+file+$(COV_DATA)/$(1).dat
endif

# Shaping, scheduling and preemption under the users' own parameters: shapers programmed
# with the tc cbs formulas (share of line time and the credit of every shaped frame
# against dv/model/vg_cbs_model.sv), the cut-through start threshold swept over its range
# against the latency model, the schedule across PTP steps with the frame-window checker,
# change times on a multiple of the cycle time, taprio statistics, verification restart
# on a link failure, and express frames in short windows behind preemptable frames (name
# | configuration | seed | plusargs).
TOP_TESTS_TSN := \
  top_gw25_cbs_tc:gateway:700:+rate25g \
  top_gw10_cbs_tc_1522:gateway:701: \
  top_sp10_cbs_tc:sensor_port:702: \
  top_gw25_cbs_tc1_64:gateway:703:+rate25g \
  top_gw25_ct_sweep:gateway:704:+rate25g \
  top_gw10_ct_sweep:gateway:705: \
  top_sp10_ct_sweep:sensor_port:706: \
  top_gw10_tas_step:gateway:707: \
  top_gw25_tas_step:gateway:708:+rate25g \
  top_sp10_tas_step:sensor_port:709: \
  top_gw10_tas_chg_mult:gateway:710: \
  top_gw25_tas_chg_mult:gateway:711:+rate25g \
  top_sp10_tas_chg_mult:sensor_port:712: \
  top_gw10_taprio_stats:gateway:713: \
  top_gw25_taprio_stats:gateway:714:+rate25g \
  top_sp10_taprio_stats:sensor_port:715: \
  top_gw10_mm_link_flap:gateway:716:+far \
  top_gw25_mm_link_flap:gateway:717:+far~+rate25g \
  top_sp10_mm_link_flap:sensor_port:718:+far \
  top_gw10_tas_guard_pre:gateway:719:+far \
  top_gw25_tas_guard_pre:gateway:720:+far~+rate25g \
  top_sp10_tas_guard_pre:sensor_port:721:+far
TEST_NAMES += $(foreach t,$(TOP_TESTS_TSN),$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TESTS_TSN),$(eval $(call top_test_rule,$(t))))

# Pause at every wait point, the guard band under a preemptable stream, the statistics
# record of frames cut at the maximum, reset values and list-window strobes, and the rate
# select through the driver: a PAUSE or PFC pause racing with a quiesce hold and with
# MAC_CTRL.TX_EN low; express frames that fit their window behind a continuous
# preemptable stream, with the frame-window checker; both MACs' counters for frames cut at
# every lane of a MAX_FRAME_LEN sweep; every register's reset value before and after a
# ConfigChange and PSTRB in the list window; vg_mac_init and vg_mac_set_rate at both rates
# (name | configuration | seed | plusargs).
TOP_TESTS_HELD := \
  top_gw10_fc_pause_held:gateway:801:+far \
  top_sp10_fc_pause_held:sensor_port:802:+far \
  top_sp10_tas_guard_stream:sensor_port:803:+far \
  top_gw10_tas_guard_stream:gateway:804:+far \
  top_gw10_mm_rx_cut:gateway:805:+far \
  top_sp10_mm_rx_cut:sensor_port:806:+far \
  top_gw10_regs_reset:gateway:807: \
  top_sp10_regs_reset:sensor_port:808: \
  top_gw10_drv_rate:gateway:809: \
  top_gw25_drv_rate:gateway:810:+rate25g \
  top_sp10_drv_rate:sensor_port:811:
TEST_NAMES += $(foreach t,$(TOP_TESTS_HELD),$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TESTS_HELD),$(eval $(call top_test_rule,$(t))))
# Strict priority after short frames, frames queued behind a cut-through frame that ends
# in error, stored frames with preemption and a cut-through express class, the completion
# of an open cut-through frame aborted before any pop (name | configuration | seed |
# plusargs).
TOP_TESTS_ORDER := \
  top_gw10_prio_short:gateway:801: \
  top_gw25_prio_short:gateway:802:+rate25g \
  top_sp10_prio_short:sensor_port:803: \
  top_gw10_ct_err_tail:gateway:804: \
  top_gw25_ct_err_tail:gateway:805:+rate25g \
  top_sp10_ct_err_tail:sensor_port:806: \
  top_sp10_mm_store_gap:sensor_port:912: \
  top_gw10_mm_store_gap:gateway:808: \
  top_gw25_mm_store_gap:gateway:809:+rate25g \
  top_gw10_ptp_errcpl_open:gateway:810: \
  top_gw25_ptp_errcpl_open:gateway:811:+rate25g \
  top_sp10_ptp_errcpl_open:sensor_port:812:
TEST_NAMES += $(foreach t,$(TOP_TESTS_ORDER),$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TESTS_ORDER),$(eval $(call top_test_rule,$(t))))
# MAC control frames under a received PAUSE: FC_CMD.SEND while the data frames are held
# (MAC_CTRL.TX_EN low before the pause and high again inside it), and on the sensor-port
# VERIFY and RESPOND mPackets with the preemptable MAC on (name | configuration | seed |
# plusargs).
TOP_TESTS_FCCTRL := \
  top_gw10_fc_ctrl_pause:gateway:821:+far \
  top_sp10_fc_ctrl_pause:sensor_port:822:+far
TEST_NAMES += $(foreach t,$(TOP_TESTS_FCCTRL),$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TESTS_FCCTRL),$(eval $(call top_test_rule,$(t))))
