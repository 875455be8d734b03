# TX MAC merge unit tests (class-based, one build shared by every test of the suite):
# vg_txmm_top fed by an express and a preemptable stream, its output checked against the
# MAC merge reference model in dv/model (fragment rules, labels, verify/respond), written
# from the specification, never from the RTL.
TXMM_TESTS := txmm_merge txmm_points txmm_hold txmm_verify_ok txmm_verify_fail \
              txmm_fc_pause txmm_fc_pfc txmm_fc_preempt
TEST_NAMES += $(TXMM_TESTS)
TXMM_BIN   := $(BUILD)/txmm/tb_txmm
TXMM_SRCS  := $(wildcard rtl/txmm/*.v rtl/common/generic/*.v $(RTL_INC_DEPS) dv/assert/common/*.sv \
              dv/assert/txmm/*.sv dv/tests/txmm/* dv/model/vg_mpacket.sv \
              dv/model/vg_mm_model.sv dv/dpi/vg_zlib_dpi.c)

TXMM_FLAGS := +incdir+rtl/include +incdir+rtl/include/cfg_gateway +incdir+dv/tests/txmm \
              +incdir+dv/model -f rtl/common/common.f -f rtl/txmm/txmm.f \
              $(sort $(wildcard dv/assert/common/*.sv dv/assert/txmm/*.sv)) \
              dv/tests/txmm/txmm_if.sv dv/tests/txmm/txmm_pkg.sv dv/tests/txmm/tb_txmm.sv \
              dv/dpi/vg_zlib_dpi.c -LDFLAGS -lz --top-module tb_txmm --timescale 1ns/1ps

$(TXMM_BIN): $(TXMM_SRCS)
	@mkdir -p $(BUILD)/txmm $(BUILD)/logs
	@echo "verilator build: $@"
	@$(VERILATOR) $(VL_SIM_FLAGS) $(TXMM_FLAGS) --Mdir $(BUILD)/txmm -o tb_txmm \
	  > $(BUILD)/logs/txmm_build.log 2>&1 || (tail -n 30 $(BUILD)/logs/txmm_build.log; exit 1)

# txmm_run(test, seed)
txmm_run = $(TXMM_BIN) $(VL_RUN_FLAGS) +verilator+seed+$(2) +TEST=$(1)

.PHONY: $(addprefix test-,$(TXMM_TESTS))
test-txmm_merge: $(TXMM_BIN)
	$(call run_test,txmm_merge,$(call txmm_run,txmm_merge,91))
test-txmm_points: $(TXMM_BIN)
	$(call run_test,txmm_points,$(call txmm_run,txmm_points,92))
test-txmm_hold: $(TXMM_BIN)
	$(call run_test,txmm_hold,$(call txmm_run,txmm_hold,93))
test-txmm_verify_ok: $(TXMM_BIN)
	$(call run_test,txmm_verify_ok,$(call txmm_run,txmm_verify_ok,94))
test-txmm_verify_fail: $(TXMM_BIN)
	$(call run_test,txmm_verify_fail,$(call txmm_run,txmm_verify_fail,95))
# PAUSE/PFC generator and the merge's MAC control source (expected frames from the test's
# model of the specification, octets from the standards' frame layout)
test-txmm_fc_pause: $(TXMM_BIN)
	$(call run_test,txmm_fc_pause,$(call txmm_run,txmm_fc_pause,96))
test-txmm_fc_pfc: $(TXMM_BIN)
	$(call run_test,txmm_fc_pfc,$(call txmm_run,txmm_fc_pfc,97))
test-txmm_fc_preempt: $(TXMM_BIN)
	$(call run_test,txmm_fc_preempt,$(call txmm_run,txmm_fc_preempt,98))

# Verification restart on a link failure (a partner that then does not respond, then one
# that does) and holdAdvance/releaseAdvance read back and measured, with the merge's
# status toward the selector (mm_pre_busy_o, mm_pre_yield_octets_o)
TXMM_TSN_TESTS := txmm_link_flap txmm_adv
TEST_NAMES += $(TXMM_TSN_TESTS)
.PHONY: $(addprefix test-,$(TXMM_TSN_TESTS))
test-txmm_link_flap: $(TXMM_BIN)
	$(call run_test,txmm_link_flap,$(call txmm_run,txmm_link_flap,99) +WATCHDOG=2000000)
test-txmm_adv: $(TXMM_BIN)
	$(call run_test,txmm_adv,$(call txmm_run,txmm_adv,100))

# MAC_CTRL.TX_EN at the merge: no first beat of any source taken unless cfg_tx_en_i was high
# one cycle before (+TXEN_LAT=2: two cycles; the checker's TXEN_LAT in txmm_bind.sv must
# agree), a started frame or mPacket finishes, toggled under traffic from every source
TXMM_TXEN_TESTS := txmm_txen
TEST_NAMES += $(TXMM_TXEN_TESTS)
.PHONY: $(addprefix test-,$(TXMM_TXEN_TESTS))
test-txmm_txen: $(TXMM_BIN)
	$(call run_test,txmm_txen,$(call txmm_run,txmm_txen,101))
