# TX framer unit tests (class-based, one build shared by every test of the suite), with a
# MAC-level loopback test through the RX MAC and a test with the TX MAC merge in front.
# Expected line octets, gaps (deficit idle count) and counters come from the independent
# model in dv/tests/txfr written from the specification, the FCS from zlib's crc32
# (DPI-C), never from the RTL.
TXFR_TESTS := txfr_basic txfr_nopad txfr_err txfr_ipg txfr_linerate txfr_fault txfr_txen \
              txfr_reset txfr_loopback txfr_txmm
TXFR_TESTS += txfr_mpkt
TXFR_TESTS += txfr_onestep txfr_onestep_mpkt
TEST_NAMES += $(TXFR_TESTS)
TXFR_BIN   := $(BUILD)/txfr/tb_txfr
TXFR_SRCS  := $(wildcard rtl/txfr/*.v rtl/rxmac/*.v rtl/txmm/*.v rtl/common/generic/*.v \
              $(RTL_INC_DEPS) \
              dv/assert/common/*.sv dv/assert/txfr/*.sv dv/assert/rxmac/*.sv \
              dv/assert/txmm/*.sv \
              dv/tests/txfr/* dv/tests/rxmac/* dv/dpi/vg_zlib_dpi.c dv/model/vg_mpacket.sv \
              dv/model/vg_mm_model.sv)

TXFR_FLAGS := +incdir+rtl/include +incdir+rtl/include/cfg_gateway \
              +incdir+dv/tests/txfr +incdir+dv/tests/rxmac +incdir+dv/model \
              -f rtl/common/common.f -f rtl/txfr/txfr.f -f rtl/rxmac/rxmac.f -f rtl/txmm/txmm.f \
              $(sort $(wildcard dv/assert/common/*.sv dv/assert/txfr/*.sv dv/assert/rxmac/*.sv \
                dv/assert/txmm/*.sv)) \
              dv/tests/txfr/txfr_if.sv dv/tests/rxmac/rxmac_if.sv \
              dv/tests/rxmac/rxmac_pkg.sv dv/tests/txfr/txfr_pkg.sv \
              dv/tests/txfr/tb_txfr.sv dv/dpi/vg_zlib_dpi.c -LDFLAGS -lz \
              --top-module tb_txfr --timescale 1ns/1ps

$(TXFR_BIN): $(TXFR_SRCS)
	@mkdir -p $(BUILD)/txfr $(BUILD)/logs
	@echo "verilator build: $@"
	@$(VERILATOR) $(VL_SIM_FLAGS) $(TXFR_FLAGS) --Mdir $(BUILD)/txfr -o tb_txfr \
	  > $(BUILD)/logs/txfr_build.log 2>&1 || (tail -n 30 $(BUILD)/logs/txfr_build.log; exit 1)

# txfr_run(test, seed)
txfr_run = $(TXFR_BIN) $(VL_RUN_FLAGS) +verilator+seed+$(2) +TEST=$(1)

.PHONY: $(addprefix test-,$(TXFR_TESTS))
test-txfr_basic: $(TXFR_BIN)
	$(call run_test,txfr_basic,$(call txfr_run,txfr_basic,71))
test-txfr_nopad: $(TXFR_BIN)
	$(call run_test,txfr_nopad,$(call txfr_run,txfr_nopad,72))
test-txfr_err: $(TXFR_BIN)
	$(call run_test,txfr_err,$(call txfr_run,txfr_err,73))
test-txfr_ipg: $(TXFR_BIN)
	$(call run_test,txfr_ipg,$(call txfr_run,txfr_ipg,74))
test-txfr_linerate: $(TXFR_BIN)
	$(call run_test,txfr_linerate,$(call txfr_run,txfr_linerate,75))
test-txfr_fault: $(TXFR_BIN)
	$(call run_test,txfr_fault,$(call txfr_run,txfr_fault,76))
test-txfr_txen: $(TXFR_BIN)
	$(call run_test,txfr_txen,$(call txfr_run,txfr_txen,77))
test-txfr_reset: $(TXFR_BIN)
	$(call run_test,txfr_reset,$(call txfr_run,txfr_reset,78))
test-txfr_loopback: $(TXFR_BIN)
	$(call run_test,txfr_loopback,$(call txfr_run,txfr_loopback,79))
test-txfr_txmm: $(TXFR_BIN)
	$(call run_test,txfr_txmm,$(call txfr_run,txfr_txmm,80) +TXMM)
test-txfr_mpkt: $(TXFR_BIN)
	$(call run_test,txfr_mpkt,$(call txfr_run,txfr_mpkt,81))
test-txfr_onestep: $(TXFR_BIN)
	$(call run_test,txfr_onestep,$(call txfr_run,txfr_onestep,82))
test-txfr_onestep_mpkt: $(TXFR_BIN)
	$(call run_test,txfr_onestep_mpkt,$(call txfr_run,txfr_onestep_mpkt,83))
