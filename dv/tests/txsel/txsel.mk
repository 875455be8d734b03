# Transmission selector unit tests (class-based, one build shared by every test). Expected
# gate states, hold requests, change times and shaper rates come from the schedule model in
# dv/tests/txsel, written from IEEE 802.1Q (scheduled traffic, credit-based shaper), and the
# queue, engine and line model of the queue manager's contract, never from the RTL.
TXSEL_SP_TESTS := txsel_sp_gates txsel_sp_cbs txsel_sp_cbs_gate
TXSEL_TESTS := txsel_gates txsel_switch txsel_guard txsel_cbs txsel_hold txsel_reset \
               txsel_step txsel_overrun txsel_rate txsel_gates_10g txsel_cbs_10g \
               txsel_guard_10g txsel_guard_span txsel_guard_span_10g txsel_cbs_gate txsel_cbs_gate_10g \
               $(TXSEL_SP_TESTS)
TEST_NAMES  += $(TXSEL_TESTS)
TXSEL_BIN   := $(BUILD)/txsel/tb_txsel
TXSEL_SRCS  := $(wildcard rtl/txsel/*.v rtl/common/generic/*.v \
               $(RTL_INC_DEPS) dv/assert/common/*.sv \
               dv/assert/txsel/*.sv dv/tests/txsel/* dv/model/vg_cbs_model.sv)
TXSEL_FLAGS := +incdir+rtl/include +incdir+rtl/include/cfg_gateway +incdir+dv/tests/txsel \
               +incdir+dv/model \
               -f rtl/common/common.f -f rtl/txsel/txsel.f \
               $(sort $(wildcard dv/assert/common/*.sv dv/assert/txsel/*.sv)) \
               dv/tests/txsel/txsel_if.sv dv/tests/txsel/txsel_pkg.sv dv/tests/txsel/tb_txsel.sv \
               --top-module tb_txsel --timescale 1ns/1ps

$(TXSEL_BIN): $(TXSEL_SRCS)
	@mkdir -p $(BUILD)/txsel $(BUILD)/logs
	@echo "verilator build: $@"
	@$(VERILATOR) $(VL_SIM_FLAGS) $(TXSEL_FLAGS) --Mdir $(BUILD)/txsel -o tb_txsel \
	  > $(BUILD)/logs/txsel_build.log 2>&1 || (tail -n 30 $(BUILD)/logs/txsel_build.log; exit 1)

# txsel_run(test, seed)
txsel_run = $(TXSEL_BIN) $(VL_RUN_FLAGS) +verilator+seed+$(2) +TEST=$(1)

.PHONY: $(addprefix test-,$(TXSEL_TESTS))
test-txsel_gates: $(TXSEL_BIN)
	$(call run_test,txsel_gates,$(call txsel_run,txsel_gates,301))
test-txsel_switch: $(TXSEL_BIN)
	$(call run_test,txsel_switch,$(call txsel_run,txsel_switch,302))
test-txsel_guard: $(TXSEL_BIN)
	$(call run_test,txsel_guard,$(call txsel_run,txsel_guard,303))
test-txsel_cbs: $(TXSEL_BIN)
	$(call run_test,txsel_cbs,$(call txsel_run,txsel_cbs,304))
test-txsel_hold: $(TXSEL_BIN)
	$(call run_test,txsel_hold,$(call txsel_run,txsel_hold,305))
test-txsel_reset: $(TXSEL_BIN)
	$(call run_test,txsel_reset,$(call txsel_run,txsel_reset,306))
test-txsel_step: $(TXSEL_BIN)
	$(call run_test,txsel_step,$(call txsel_run,txsel_step,307))
test-txsel_gates_10g: $(TXSEL_BIN)
	$(call run_test,txsel_gates_10g,$(call txsel_run,txsel_gates,308) +rate10g +NAME=txsel_gates_10g)
test-txsel_cbs_10g: $(TXSEL_BIN)
	$(call run_test,txsel_cbs_10g,$(call txsel_run,txsel_cbs,309) +rate10g +NAME=txsel_cbs_10g)
test-txsel_overrun: $(TXSEL_BIN)
	$(call run_test,txsel_overrun,$(call txsel_run,txsel_overrun,310))

# the same bench in the sensor-port parameters (2 classes, 8 list entries, 1 shaper), 10G
TXSEL_SP_BIN := $(BUILD)/txsel_sp/tb_txsel
$(TXSEL_SP_BIN): $(TXSEL_SRCS)
	@mkdir -p $(BUILD)/txsel_sp $(BUILD)/logs
	@echo "verilator build: $@"
	@$(VERILATOR) $(VL_SIM_FLAGS) +define+TXSEL_SP $(TXSEL_FLAGS) --Mdir $(BUILD)/txsel_sp \
	  -o tb_txsel > $(BUILD)/logs/txsel_sp_build.log 2>&1 || \
	  (tail -n 30 $(BUILD)/logs/txsel_sp_build.log; exit 1)

test-txsel_sp_gates: $(TXSEL_SP_BIN)
	$(call run_test,txsel_sp_gates,$(TXSEL_SP_BIN) $(VL_RUN_FLAGS) +verilator+seed+311 \
	  +TEST=txsel_gates +rate10g +NAME=txsel_sp_gates)
test-txsel_sp_cbs: $(TXSEL_SP_BIN)
	$(call run_test,txsel_sp_cbs,$(TXSEL_SP_BIN) $(VL_RUN_FLAGS) +verilator+seed+312 \
	  +TEST=txsel_cbs +rate10g +NAME=txsel_sp_cbs)
test-txsel_rate: $(TXSEL_BIN)
	$(call run_test,txsel_rate,$(call txsel_run,txsel_rate,313))
test-txsel_guard_10g: $(TXSEL_BIN)
	$(call run_test,txsel_guard_10g,$(call txsel_run,txsel_guard,314) +rate10g +NAME=txsel_guard_10g)
test-txsel_guard_span: $(TXSEL_BIN)
	$(call run_test,txsel_guard_span,$(call txsel_run,txsel_guard_span,315))
test-txsel_guard_span_10g: $(TXSEL_BIN)
	$(call run_test,txsel_guard_span_10g,$(call txsel_run,txsel_guard_span,316) +rate10g \
	  +NAME=txsel_guard_span_10g)
test-txsel_cbs_gate: $(TXSEL_BIN)
	$(call run_test,txsel_cbs_gate,$(call txsel_run,txsel_cbs_gate,317))
test-txsel_cbs_gate_10g: $(TXSEL_BIN)
	$(call run_test,txsel_cbs_gate_10g,$(call txsel_run,txsel_cbs_gate,318) +rate10g \
	  +NAME=txsel_cbs_gate_10g)
test-txsel_sp_cbs_gate: $(TXSEL_SP_BIN)
	$(call run_test,txsel_sp_cbs_gate,$(TXSEL_SP_BIN) $(VL_RUN_FLAGS) +verilator+seed+319 \
	  +TEST=txsel_cbs_gate +rate10g +NAME=txsel_sp_cbs_gate)

# Shapers under the tc cbs formulas, the hiCredit/loCredit clamp, the guard band's close
# arithmetic and its preemption charge, holdAdvance/releaseAdvance, the schedule across PTP
# steps, change times on a multiple of the cycle time, per-class overrun events, strict
# priority across pops of short frames, the list window's write strobes with the reset
# value of the change time, and the guard band's line model under a preemptable stream
# (name | build gw or sp | seed | test | plusargs joined by ~). The credit curve of every
# shaped frame comes from the shaper model dv/model/vg_cbs_model.sv.
TXSEL_TSN := \
  txsel_cbs_tc_mix:gw:320:txsel_cbs_tc:+NSH=4 \
  txsel_cbs_tc_64:gw:321:txsel_cbs_tc:+NSH=4~+SIZE=64 \
  txsel_cbs_tc_1522:gw:322:txsel_cbs_tc:+NSH=4~+SIZE=1522 \
  txsel_cbs_tc1_mix:gw:323:txsel_cbs_tc:+NSH=1 \
  txsel_cbs_tc_sched:gw:324:txsel_cbs_tc:+NSH=4~+SCHED \
  txsel_cbs_tc1_sched:gw:325:txsel_cbs_tc:+NSH=1~+SCHED~+SIZE=1522 \
  txsel_cbs_tc_mix_10g:gw:326:txsel_cbs_tc:+NSH=4~+rate10g \
  txsel_cbs_tc_64_10g:gw:327:txsel_cbs_tc:+NSH=4~+SIZE=64~+rate10g \
  txsel_cbs_tc_sched_10g:gw:328:txsel_cbs_tc:+NSH=4~+SCHED~+rate10g~+WATCHDOG_MS=60 \
  txsel_cbs_tc1_1522_10g:gw:329:txsel_cbs_tc:+NSH=1~+SIZE=1522~+rate10g \
  txsel_sp_cbs_tc_mix:sp:330:txsel_cbs_tc:+rate10g \
  txsel_sp_cbs_tc_64:sp:331:txsel_cbs_tc:+SIZE=64~+rate10g \
  txsel_sp_cbs_tc_1522:sp:332:txsel_cbs_tc:+SIZE=1522~+rate10g \
  txsel_sp_cbs_tc_sched:sp:333:txsel_cbs_tc:+SCHED~+rate10g \
  txsel_cbs_clamp:gw:334:txsel_cbs_clamp: \
  txsel_cbs_clamp_10g:gw:335:txsel_cbs_clamp:+rate10g \
  txsel_sp_cbs_clamp:sp:336:txsel_cbs_clamp:+rate10g \
  txsel_guard_edge:gw:337:txsel_guard_edge: \
  txsel_guard_edge_10g:gw:338:txsel_guard_edge:+rate10g \
  txsel_sp_guard_edge:sp:339:txsel_guard_edge:+rate10g \
  txsel_guard_pre:gw:340:txsel_guard_pre: \
  txsel_guard_pre_10g:gw:341:txsel_guard_pre:+rate10g \
  txsel_hold_adv:gw:342:txsel_hold_adv: \
  txsel_hold_adv_10g:gw:343:txsel_hold_adv:+rate10g \
  txsel_step_rand:gw:344:txsel_step_rand: \
  txsel_step_rand_10g:gw:345:txsel_step_rand:+rate10g \
  txsel_sp_step_rand:sp:346:txsel_step_rand:+rate10g \
  txsel_chg_mult:gw:347:txsel_chg_mult: \
  txsel_chg_mult_10g:gw:348:txsel_chg_mult:+rate10g \
  txsel_sp_chg_mult:sp:349:txsel_chg_mult:+rate10g \
  txsel_ovr_stat:gw:350:txsel_ovr_stat: \
  txsel_ovr_stat_10g:gw:351:txsel_ovr_stat:+rate10g \
  txsel_prio:gw:352:txsel_prio: \
  txsel_prio_10g:gw:353:txsel_prio:+rate10g \
  txsel_sp_prio:sp:354:txsel_prio:+rate10g \
  txsel_window:gw:355:txsel_window: \
  txsel_sp_window:sp:356:txsel_window:+rate10g \
  txsel_guard_drift:gw:357:txsel_guard_drift: \
  txsel_guard_drift_10g:gw:358:txsel_guard_drift:+rate10g \
  txsel_sp_guard_drift:sp:359:txsel_guard_drift:+rate10g
TXSEL_TSN_NAMES := $(foreach t,$(TXSEL_TSN),$(word 1,$(subst :, ,$(t))))
TEST_NAMES += $(TXSEL_TSN_NAMES)
txsel_f = $(word $(2),$(subst :, ,$(1)))
txsel_bin_of = $(if $(filter sp,$(1)),$(TXSEL_SP_BIN),$(TXSEL_BIN))
define txsel_tsn_rule
.PHONY: test-$(call txsel_f,$(1),1)
test-$(call txsel_f,$(1),1): $(call txsel_bin_of,$(call txsel_f,$(1),2))
	$$(call run_test,$(call txsel_f,$(1),1),$(call txsel_bin_of,$(call txsel_f,$(1),2)) \
	  $$(VL_RUN_FLAGS) +verilator+seed+$(call txsel_f,$(1),3) +TEST=$(call txsel_f,$(1),4) \
	  +NAME=$(call txsel_f,$(1),1) $(subst ~, ,$(call txsel_f,$(1),5)))
endef
$(foreach t,$(TXSEL_TSN),$(eval $(call txsel_tsn_rule,$(t))))
